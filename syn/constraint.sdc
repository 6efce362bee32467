current_design $::env(DESIGN_NAME)

set clk_period 2600
create_clock -name clk -period $clk_period [get_ports clk]

# Neighbouring blocks launch and capture on the same clock. Each side of a
# port gets a fifth of the period, and inputs keep 5 % of it for hold.
set io_max [expr {0.20 * $clk_period}]
set io_min [expr {0.05 * $clk_period}]

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]
