[options]
mode prove

[engines]
abc pdr

[script]
read_slang aly_pkg.sv aly_arith_tables_pkg.sv aly_white_pkg.sv aly_rsqrt.sv aly_recip.sv aly_white_cursor.sv aly_white_mac.sv aly_white_store.sv aly_white_solve.sv --top aly_white_solve
read_verilog -formal m32_lemma.v
prep -top m32_lemma
async2sync
dffunmap
setundef -zero -undriven

[files]
rtl/pkg/aly_pkg.sv
rtl/qr/aly_arith_tables_pkg.sv
rtl/white/aly_white_pkg.sv
rtl/qr/aly_rsqrt.sv
rtl/qr/aly_recip.sv
rtl/white/aly_white_cursor.sv
rtl/white/aly_white_mac.sv
rtl/white/aly_white_store.sv
rtl/white/aly_white_solve.sv
dv/mutants/proofs/m32_lemma.v
