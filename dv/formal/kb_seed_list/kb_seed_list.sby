# Seed path, list stage: lists read their heads in order and carry the seed entry
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top aly_kb_seed_list_formal aly_pkg.sv aly_kb_pkg.sv aly_ram_1r1w.sv aly_fifo.sv aly_kb_list.sv aly_kb_list_checker.sv aly_kb_seed_list_formal.sv
prep -top aly_kb_seed_list_formal
# Leave both RAMs' read data free. The checker follows the head word that
# was read, and survivor entries never reach entry 16.
cutpoint w:u_list.head w:u_list.entry_word
opt_clean
async2sync

[files]
aly_kb_seed_list_formal.sv
../../../rtl/pkg/aly_pkg.sv
../../../rtl/kb/aly_kb_pkg.sv
../../../rtl/common/aly_ram_1r1w.sv
../../../rtl/common/aly_fifo.sv
../../../rtl/kb/aly_kb_list.sv
../../../rtl/checkers/aly_kb_list_checker.sv
