# Records of aly_wr: a job's record follows the responses of all its LLR writes
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top aly_wr_record_formal aly_pkg.sv aly_wr_pkg.sv aly_fifo.sv aly_wr_issue.sv aly_wr_record_formal.sv
prep -top aly_wr_record_formal
async2sync
memory_map
opt -fast
opt_dff -sat
opt_clean

[files]
aly_wr_record_formal.sv
../../../rtl/pkg/aly_pkg.sv
../../../rtl/wr/aly_wr_pkg.sv
../../../rtl/common/aly_fifo.sv
../../../rtl/wr/aly_wr_issue.sv
