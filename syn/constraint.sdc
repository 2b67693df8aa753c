# Aylsham-LSD timing constraints, one clock at 333 MHz (ASAP7 time unit ps)

set clock_period 3000

# The 600 ps maximum delays give the neighbouring unit a fifth of the cycle
# for its clock-to-output and wire, and leave this unit 2.3 ns after
# uncertainty. Every unit is run with the same values, so the budget holds
# on both sides of each unit boundary.
set input_max 600
set output_max 600

# The 50 ps minimum input delay is the clock-to-output of a fast-corner
# flop in the driving unit (about 41 ps) with no logic after it. The output
# minimum of -50 ps makes this unit hold its outputs for those 50 ps after
# the edge, which is what the receiving unit assumes on its inputs.
set input_min 50
set output_min -50

create_clock -name clk -period $clock_period [get_ports clk]

# Hold is checked on one clock edge, where jitter cancels, so it takes a
# 20 ps margin for skew and extraction error instead of the 100 ps of setup.
# With 100 ps a flop that feeds itself through two gates fails hold at the
# fast corner.
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# The gated clocks of aly_pm (unit_clk) are clocks of the units they feed,
# not data, so they take no output delay. Timed as data, the 55 ps from clk
# through the clock gate fails hold against the -50 ps minimum, and a hold
# buffer there would only add skew. Their skew to the ungated clock must
# be balanced when aly_top is built.
set timed_inputs [delete_from_list [all_inputs] [get_ports clk]]
set timed_outputs [delete_from_list [all_outputs] [get_ports -quiet unit_clk*]]

# interface delays, maximum for setup and minimum for hold
set_input_delay -max $input_max -clock clk $timed_inputs
set_input_delay -min $input_min -clock clk $timed_inputs
set_output_delay -max $output_max -clock clk $timed_outputs
set_output_delay -min $output_min -clock clk $timed_outputs

# In aly_top the rst_n input drives only the asynchronous pins of the reset
# synchronizer, whose job is to absorb a release at any time, so it is not
# timed. Inside a unit rst_n comes from that synchronizer, so its release is
# timed with the port delays above as recovery and removal checks.
if {[llength [get_cells -quiet -hierarchical u_reset_sync*]] > 0} {
  set_false_path -from [get_ports rst_n]
}
