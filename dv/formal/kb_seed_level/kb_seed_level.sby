# Seed path, level stage: every slot passes its vector ids on in order
[tasks]
level0
level1

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
level0: read_slang --top aly_kb_seed_level_formal aly_pkg.sv aly_kb_pkg.sv aly_ram_1r1w.sv aly_kb_level.sv aly_kb_expand.sv aly_kb_merge.sv aly_kb_order_checker.sv aly_kb_seed_level_formal.sv aly_kb_level_order_bind.sv -G LEVEL=0
level1: read_slang --top aly_kb_seed_level_formal aly_pkg.sv aly_kb_pkg.sv aly_ram_1r1w.sv aly_kb_level.sv aly_kb_expand.sv aly_kb_merge.sv aly_kb_order_checker.sv aly_kb_seed_level_formal.sv aly_kb_level_order_bind.sv
prep -top aly_kb_seed_level_formal
# Vector ids do not depend on distances or symbols, so the selection result
# and the expansion's data are left free to keep the arithmetic out.
cutpoint w:u_level.merge_pair w:u_level.child_q w:u_level.row_read w:u_level.first_word w:u_level.second_word
cutpoint w:u_level.expand_child w:u_level.expand_path w:u_level.expand_count w:u_level.expand_points w:u_level.expand_diag w:u_level.expand_kbest
opt_clean
async2sync

[files]
aly_kb_seed_level_formal.sv
../kb_level/aly_kb_level_order_bind.sv
../../../rtl/pkg/aly_pkg.sv
../../../rtl/kb/aly_kb_pkg.sv
../../../rtl/common/aly_ram_1r1w.sv
../../../rtl/kb/aly_kb_level.sv
../../../rtl/kb/aly_kb_expand.sv
../../../rtl/kb/aly_kb_merge.sv
../../../rtl/checkers/aly_kb_order_checker.sv
