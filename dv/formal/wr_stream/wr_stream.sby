# Write order of aly_wr without bound: every LLR byte written once and in stream order, two jobs interleaved
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 18

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D ALY_FORMAL --top aly_wr_stream_formal aly_pkg.sv aly_wr_pkg.sv aly_fifo.sv aly_ram_1r1w.sv aly_wr_demap.sv aly_wr_packer.sv aly_wr_issue.sv aly_wr_wdata.sv aly_wr.sv aly_wr_checker.sv aly_wr_bind.sv aly_wr_stream_formal.sv
# Skip the checks of prep, which take a minute on the unoptimized netlist.
hierarchy -top aly_wr_stream_formal
proc
flatten
opt_clean
async2sync
# Flops solve faster than arrays here.
memory_map
opt -fast

[files]
aly_wr_stream_formal.sv
../../../rtl/pkg/aly_pkg.sv
../../../rtl/wr/aly_wr_pkg.sv
../../../rtl/common/aly_fifo.sv
../../../rtl/common/aly_ram_1r1w.sv
../../../rtl/wr/aly_wr_demap.sv
../../../rtl/wr/aly_wr_packer.sv
../../../rtl/wr/aly_wr_issue.sv
../../../rtl/wr/aly_wr_wdata.sv
../../../rtl/wr/aly_wr.sv
../../../rtl/checkers/aly_wr_checker.sv
../../../rtl/checkers/aly_wr_bind.sv
