# Seed path, preparation: every taken vector writes its own list head
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --top aly_kb_seed_prep_formal aly_pkg.sv aly_kb_pkg.sv aly_kb_prep.sv aly_kb_prep_checker.sv aly_kb_seed_prep_formal.sv
prep -top aly_kb_seed_prep_formal
async2sync

[files]
aly_kb_seed_prep_formal.sv
../../../rtl/pkg/aly_pkg.sv
../../../rtl/kb/aly_kb_pkg.sv
../../../rtl/kb/aly_kb_prep.sv
../../../rtl/checkers/aly_kb_prep_checker.sv
