# Write order of aly_wr: every LLR byte written once, in stream order
[tasks]
writes
complete
cover

[options]
writes: mode bmc
writes: depth 11
complete: mode bmc
complete: depth 21
cover: mode cover
cover: depth 23

[engines]
smtbmc yices

[script]
writes: read_slang -G CHECK_COMPLETE=0 --top aly_wr_order_formal aly_pkg.sv aly_wr_pkg.sv aly_fifo.sv aly_ram_1r1w.sv aly_skid.sv aly_wr_demap.sv aly_wr_packer.sv aly_wr_issue.sv aly_wr_wdata.sv aly_wr.sv aly_wr_order_formal.sv
complete: read_slang -G CHECK_WRITES=0 --top aly_wr_order_formal aly_pkg.sv aly_wr_pkg.sv aly_fifo.sv aly_ram_1r1w.sv aly_skid.sv aly_wr_demap.sv aly_wr_packer.sv aly_wr_issue.sv aly_wr_wdata.sv aly_wr.sv aly_wr_order_formal.sv
cover: read_slang --top aly_wr_order_formal aly_pkg.sv aly_wr_pkg.sv aly_fifo.sv aly_ram_1r1w.sv aly_skid.sv aly_wr_demap.sv aly_wr_packer.sv aly_wr_issue.sv aly_wr_wdata.sv aly_wr.sv aly_wr_order_formal.sv
prep -top aly_wr_order_formal
async2sync
# Flops solve faster than arrays here.
memory_map
opt -fast

[files]
aly_wr_order_formal.sv
../../../rtl/pkg/aly_pkg.sv
../../../rtl/wr/aly_wr_pkg.sv
../../../rtl/common/aly_fifo.sv
../../../rtl/common/aly_ram_1r1w.sv
../../../rtl/common/aly_skid.sv
../../../rtl/wr/aly_wr_demap.sv
../../../rtl/wr/aly_wr_packer.sv
../../../rtl/wr/aly_wr_issue.sv
../../../rtl/wr/aly_wr_wdata.sv
../../../rtl/wr/aly_wr.sv
