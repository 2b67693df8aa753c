# Selection of one K-best level: every vector keeps exactly its K smallest children
[tasks]
prove: default
cover
wide
level3

[options]
prove: mode prove
prove: depth 2
wide: mode prove
wide: depth 2
level3: mode prove
level3: depth 2
cover: mode cover
cover: depth 24
# writing the witness takes minutes, so it is kept to the witness files
cover: vcd off

[engines]
prove: smtbmc bitwuzla
wide: smtbmc bitwuzla
level3: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
# The level only compares and copies distances, so 3-bit distances give
# every order of the followed vector's 8 children, ties included. Task
# wide takes them at their full 24 bits, in about twice the time, and task
# level3 proves the last level of the engine instead of level 1.
prove: read_slang -G DISTANCE_BITS=3 --top aly_kb_level_formal aly_pkg.sv aly_kb_pkg.sv aly_ram_1r1w.sv aly_kb_level.sv aly_kb_expand.sv aly_kb_merge.sv aly_kb_order_checker.sv aly_kb_level_formal.sv aly_kb_level_order_bind.sv
level3: read_slang -G DISTANCE_BITS=3 -G LEVEL=3 --top aly_kb_level_formal aly_pkg.sv aly_kb_pkg.sv aly_ram_1r1w.sv aly_kb_level.sv aly_kb_expand.sv aly_kb_merge.sv aly_kb_order_checker.sv aly_kb_level_formal.sv aly_kb_level_order_bind.sv
wide: read_slang --top aly_kb_level_formal aly_pkg.sv aly_kb_pkg.sv aly_ram_1r1w.sv aly_kb_level.sv aly_kb_expand.sv aly_kb_merge.sv aly_kb_order_checker.sv aly_kb_level_formal.sv aly_kb_level_order_bind.sv
cover: read_slang -G ONE_VECTOR=1 --top aly_kb_level_formal aly_pkg.sv aly_kb_pkg.sv aly_ram_1r1w.sv aly_kb_level.sv aly_kb_expand.sv aly_kb_merge.sv aly_kb_order_checker.sv aly_kb_level_formal.sv aly_kb_level_order_bind.sv
prep -top aly_kb_level_formal
# The children's distances come from the harness, so the expansion and the
# next-child arithmetic are cut loose, with the row and path RAMs they feed.
cutpoint w:u_level.row_read w:u_level.first_word w:u_level.second_word w:u_level.new_child
cutpoint w:u_level.expand_child w:u_level.expand_path w:u_level.expand_count w:u_level.expand_points w:u_level.expand_diag w:u_level.expand_kbest
opt_clean
async2sync

[files]
aly_kb_level_formal.sv
aly_kb_level_order_bind.sv
../../../rtl/pkg/aly_pkg.sv
../../../rtl/kb/aly_kb_pkg.sv
../../../rtl/common/aly_ram_1r1w.sv
../../../rtl/kb/aly_kb_level.sv
../../../rtl/kb/aly_kb_expand.sv
../../../rtl/kb/aly_kb_merge.sv
../../../rtl/checkers/aly_kb_order_checker.sv
