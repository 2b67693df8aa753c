rtl/pkg/aly_pkg.sv
rtl/qr/aly_arith_tables_pkg.sv
rtl/white/aly_white_pkg.sv
rtl/common/aly_fifo.sv
rtl/common/aly_ram_1r1w.sv
rtl/common/aly_fifo_ram.sv
rtl/qr/aly_recip.sv
rtl/qr/aly_rsqrt.sv
rtl/white/aly_white.sv
rtl/white/aly_white_apply.sv
rtl/white/aly_white_cursor.sv
rtl/white/aly_white_mac.sv
rtl/white/aly_white_store.sv
rtl/white/aly_white_solve.sv
