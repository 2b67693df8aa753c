# Top-two tree of aly_kb: each turn yields the two smallest keys, four parents
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -G PARENTS=4 -G ALWAYS_LOADED=1 --top aly_kb_merge_formal aly_pkg.sv aly_kb_pkg.sv aly_kb_tree_order_pkg.sv aly_kb_merge.sv aly_kb_merge_formal.sv
prep -top aly_kb_merge_formal
async2sync

[files]
aly_kb_merge_formal.sv
../../../rtl/pkg/aly_pkg.sv
../../../rtl/kb/aly_kb_pkg.sv
../../../rtl/checkers/aly_kb_tree_order_pkg.sv
../../../rtl/kb/aly_kb_merge.sv
