# Aylsham-LSD timing constraints, one clock at 333 MHz (ASAP7 time unit ps)

set clock_period 3000

# Unit outputs are registered. A unit may spend 500 ps from its last flop to
# an output port and 2,300 ps from an input port to its first flop, which
# leaves 100 ps of the cycle after setup uncertainty for the wire between
# them. The input delay is the driving unit's 500 ps plus the wire, and the
# output delay the receiving unit's 2,300 ps plus the wire, so on every
# boundary the two add up to the period.
set input_max 600
set output_max 2400
set wire_max 100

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

# The port delays are referred to the ideal clock edge, which is the edge
# at every flop of aly_top while its clocks are ideal. After clock tree
# synthesis of a unit on its own, the place-and-route flow sets
# aly_clock_reference to a clock pin of the unit's tree and reads this file
# again (syn/clock_reference.tcl), so the delays are referred to the edge at
# that pin, as a balanced tree in aly_top gives at every unit.
set reference {}
if {[info exists ::aly_clock_reference]} {
  set reference [list -reference_pin [get_pins $::aly_clock_reference]]
}

# interface delays, maximum for setup and minimum for hold
set_input_delay -max $input_max -clock clk {*}$reference $timed_inputs
set_input_delay -min $input_min -clock clk {*}$reference $timed_inputs
set_output_delay -max $output_max -clock clk {*}$reference $timed_outputs
set_output_delay -min $output_min -clock clk {*}$reference $timed_outputs

# Ports that cannot be registered take a budget pair instead. Each pair
# names the driving unit's output and the receiving unit's input of one
# connection, and its two delays add up to the period.
set port_budgets {}

# The engines decode their vector ready from several flops, and aly_rd its
# start ready, and each receiver only pops a FIFO or loads flops with it.
# Every other ready of aly_wr, aly_llr, aly_lin and the K-best array comes
# from a flop or a skid buffer, so no ready crosses more than one unit
# boundary without a flop.
lappend port_budgets {*}{
  aly_kb disp_kb_ready output 2200
  aly_kb_dispatch disp_kb_ready* input 800
  aly_rd cfg_rd_start_ready output 2200
  aly_cfg cfg_rd_start_ready input 800
}

# aly_qr decodes its input readies from the offered item and from flops,
# and the stream fork passes them to aly_rd (and the merges to aly_white)
# without a flop.
lappend port_budgets {*}{
  aly_qr rd_qr_re_ready output 1450
  aly_rd rd_re_ready input 1550
  aly_white white_qr_re_ready input 1550
  aly_qr rd_qr_chan_ready output 1900
  aly_rd rd_chan_ready input 1100
  aly_white white_qr_chan_ready input 1100
}

# aly_mmse decodes its input readies from the offered item as well, and the
# fork joins them with those of aly_qr. Its output delays are at least those
# of aly_qr, so each sum with the input delay of aly_rd is at least the
# period.
lappend port_budgets {*}{
  aly_mmse rd_mmse_re_ready output 1600
  aly_mmse rd_mmse_chan_ready output 1900
}

# aly_idft decodes its input ready from the offered item and from flops.
lappend port_budgets {*}{
  aly_idft mmse_idft_ready output 1900
  aly_mmse mmse_idft_ready input 1100
}

# aly_white decodes its sample ready from the offered item's marker and
# context, and its inverse ready from the offered valid. Both drivers pop a
# FIFO with it.
lappend port_budgets {*}{
  aly_white idft_white_ready output 1800
  aly_idft idft_white_ready input 1200
  aly_white mmse_white_ready output 1800
  aly_mmse mmse_white_ready input 1200
}

# aly_pm drives every gate open signal straight from a flop. The units below
# AND it into their input readies and AXI readies, so the receiving unit
# takes the larger share. aly_lin, aly_llr and aly_wr load it only into
# flops and keep the default.
lappend port_budgets {*}{
  aly_pm unit_gate_open* output 2600
  aly_rd gate_open input 400
  aly_qr gate_open input 400
  aly_mmse gate_open input 400
  aly_idft gate_open input 400
  aly_white gate_open input 400
  aly_kb gate_open input 400
  aly_kb_array engine_gate_open* input 400
}

# The busy outputs and the credit take of aly_rd are decoded from many
# state flops, and aly_rd passes an abort to them without a flop. aly_pm and
# aly_cfg register them.
lappend port_budgets {*}{
  aly_rd busy output 1900
  aly_pm unit_busy[0] input 1100
  aly_white busy output 1900
  aly_pm unit_busy[9] input 1100
  aly_mmse busy output 1900
  aly_pm unit_busy[1] input 1100
  aly_qr busy output 1900
  aly_pm unit_busy[2] input 1100
  aly_rd rd_cfg_credit_take_valid output 1900
  aly_cfg rd_cfg_credit_take_valid input 1100
}

# aly_cfg gates its AXI-Lite readies with rst_n, which comes from the last
# flop of the reset synchronizer in aly_top through the reset tree only.
lappend port_budgets {*}{
  aly_cfg rst_n input 400
}

# apply the pairs of this unit
set design [current_design]
foreach {unit port direction delay} $port_budgets {
  if {$unit ne $design} {
    continue
  }
  if {$direction eq "output"} {
    set_output_delay -max $delay -clock clk {*}$reference [get_ports $port]
  } else {
    set_input_delay -max $delay -clock clk {*}$reference [get_ports $port]
  }
}

# In aly_top the rst_n input drives only the asynchronous pins of the reset
# synchronizer, whose job is to absorb a release at any time, so it is not
# timed. Inside a unit rst_n comes from that synchronizer, so its release is
# timed with the port delays above as recovery and removal checks.
if {[llength [get_cells -quiet -hierarchical u_reset_sync*]] > 0} {
  set_false_path -from [get_ports rst_n]
}
