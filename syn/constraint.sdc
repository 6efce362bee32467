current_design $::env(DESIGN_NAME)

set clk_period 2600
create_clock -name clk -period $clk_period [get_ports clk]

# Neighbouring blocks launch and capture on the same clock. Each side of a
# port gets a fifth of the period. An input changes no earlier than 5 % of
# the period after the edge, and an output need not hold past the edge.
set input_max [expr {0.20 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_max [expr {0.20 * $clk_period}]
set output_min 0

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
