`verilator_config
// Package functions take a whole vector or candidate and read only the fields of one level.
lint_off -rule UNUSEDSIGNAL -file "*aly_kb_pkg.sv"
// The nearest point comes from midpoint comparisons, so the engine never reads 1/R_ii.
lint_off -rule UNUSEDSIGNAL -file "*aly_kb_prep.sv" -match "*vector_q*"
// Level 0 holds one parent, so only the low bit of a parent rank is decoded there.
lint_off -rule UNUSEDSIGNAL -file "*aly_kb_level.sv" -match "*'rank'*"
// The winning parent is read for its zigzag state only, because its two candidates reach the update through the selector.
lint_off -rule UNUSEDSIGNAL -file "*aly_kb_level.sv" -match "*_parent'*"
// The dispatcher has no use for the occupancy outputs of its FIFOs.
lint_off -rule PINCONNECTEMPTY -file "*aly_kb_dispatch.sv"
// The lin item's header and subcarrier repeat the rot item's, which the array checker asserts.
lint_off -rule UNUSEDSIGNAL -file "*aly_kb_dispatch.sv" -match "*lin_item*"
// The list's context repeats the header in the dispatch order, which the array checker asserts.
lint_off -rule UNUSEDSIGNAL -file "*aly_kb_collect.sv" -match "*'list'*"
// Checkers compare selected fields of whole items.
lint_off -rule UNUSEDSIGNAL -file "*aly_kb_*checker.sv"
