current_design $::env(DESIGN_NAME)

set clk_period 2600
create_clock -name clk -period $clk_period [get_ports clk]

# Ports are timed against a virtual clock with no latency, the edge at the
# design's own clock pin. The island must deliver the clock to the clock pin of
# every unit at the same time, and each unit balances its own tree behind it. A
# unit with a deep tree (the TCM macros see 420 to 640 ps) has to buffer its
# input hold paths by its own insertion delay.
create_clock -name clk_io -period $clk_period

# hold point
# Every input changes no earlier than 100 ps after the edge and every output
# holds until then, at both ends of every wire. The point sits near the clock
# insertion of a mid-sized unit (the fault unit sees 124 ps at the slow
# corner), so inputs registered at once and flop-driven outputs at the fast
# corner share the hold buffering.
set hold_point 100

# setup point
# Island ports and the ports of a unit laid out with a budget meet at half the
# period unless the budget moves them. A design laid out or synthesized on its
# own (the core, the island blocks) gives each side a fifth of the period.
set budget [expr {[info exists ::env(CW_BUDGET_SDC)] && $::env(CW_BUDGET_SDC) ne ""}]
if {$budget || $::env(DESIGN_NAME) eq "cw_dcls_top"} {
  set input_max [expr {0.50 * $clk_period}]
  set output_max [expr {0.50 * $clk_period}]
} else {
  set input_max [expr {0.20 * $clk_period}]
  set output_max [expr {0.20 * $clk_period}]
}

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_io -max $input_max $data_inputs
set_input_delay -clock clk_io -min $hold_point $data_inputs
set_output_delay -clock clk_io -max $output_max [all_outputs]
set_output_delay -clock clk_io -min [expr {-$hold_point}] [all_outputs]

# per-port setup points read off the island's timing
if {$budget} {
  source $::env(CW_BUDGET_SDC)
}
