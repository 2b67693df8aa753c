# Seed path, engine: no list head is overwritten before its list reads it
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang --top aly_kb_seed_head_formal aly_pkg.sv aly_kb_pkg.sv aly_fifo.sv aly_ram_1r1w.sv aly_kb_prep.sv aly_kb_expand.sv aly_kb_merge.sv aly_kb_level.sv aly_kb_list.sv aly_kb.sv aly_kb_seed_head_formal.sv
prep -top aly_kb_seed_head_formal
# Only the engine's acceptance and in-flight count stay. The stages are
# replaced by the event counts that their own proofs give.
cutpoint w:u_kb.head_write w:u_kb.u_list.start w:u_kb.kb_coll_valid w:u_kb.slot_free w:u_kb.freeze_next w:u_kb.stage_busy
opt_clean
async2sync

[files]
aly_kb_seed_head_formal.sv
../../../rtl/pkg/aly_pkg.sv
../../../rtl/kb/aly_kb_pkg.sv
../../../rtl/common/aly_fifo.sv
../../../rtl/common/aly_ram_1r1w.sv
../../../rtl/kb/aly_kb_prep.sv
../../../rtl/kb/aly_kb_expand.sv
../../../rtl/kb/aly_kb_merge.sv
../../../rtl/kb/aly_kb_level.sv
../../../rtl/kb/aly_kb_list.sv
../../../rtl/kb/aly_kb.sv
