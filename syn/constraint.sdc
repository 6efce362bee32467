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

# Ports are timed against a virtual copy of the clock whose source latency
# (CW_IO_LATENCY in ps, zero unless the config sets it) stands for the clock
# insertion delay of the neighbouring flops in the island. A unit with a deep
# tree of its own sets it, so that its input hold checks do not assume
# neighbours clocked at the root.
set io_latency [expr {[info exists ::env(CW_IO_LATENCY)] ? $::env(CW_IO_LATENCY) : 0}]
create_clock -name clk_io -period $clk_period
set_clock_latency -source $io_latency [get_clocks clk_io]

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_io -max $input_max $data_inputs
set_input_delay -clock clk_io -min $input_min $data_inputs
set_output_delay -clock clk_io -max $output_max [all_outputs]
set_output_delay -clock clk_io -min $output_min [all_outputs]
