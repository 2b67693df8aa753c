rtl/pkg/aly_pkg.sv
rtl/idft/aly_idft_tables_pkg.sv
rtl/idft/aly_idft_pkg.sv
rtl/common/aly_fifo.sv
rtl/common/aly_ram_1r1w.sv
rtl/idft/aly_idft.sv
rtl/idft/aly_idft_bank.sv
rtl/idft/aly_idft_drain.sv
rtl/idft/aly_idft_engine.sv
rtl/idft/aly_idft_lane.sv
rtl/idft/aly_idft_writeback.sv
