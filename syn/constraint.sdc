# Aylsham-LSD timing constraints, one clock at 333 MHz (ASAP7 time unit ps)

set clock_period 3000
set input_max 600
set input_min 50
set output_max 600
set output_min 50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 100 [get_clocks clk]

# interface delays, maximum for setup and minimum for hold
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# The reset input feeds the synchronizer only, so it is not timed against
# clk; the synchronized release is timed as ordinary flop-to-flop paths.
set_false_path -from [get_ports rst_n]
