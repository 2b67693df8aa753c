# Quiesce bound of aly_pm: at most 2 idle cycles per quiesce or reopen
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --top aly_pm_quiesce_formal aly_pm_quiesce_formal.sv aly_clock_gate.sv aly_pm_quiesce.sv aly_pm_gate.sv
prep -top aly_pm_quiesce_formal
async2sync

[files]
aly_pm_quiesce_formal.sv
../../../rtl/common/aly_clock_gate.sv
../../../rtl/pm/aly_pm_quiesce.sv
../../../rtl/pm/aly_pm_gate.sv
