source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# The clock and the reset trees have no buffers before placement, so a reset
# synchronizer output with thousands of loads shows tens of nanoseconds of slew.
# The arcs out of every load pin of such a net are disabled rather than the
# paths through it made false, because a false path still hands the net's slew
# on through the gate it feeds to every other path there. Paths through those
# nets are left to the placed design, where they are buffered. Recovery and
# removal checks are left out for the same reason.
set sta_recovery_removal_checks_enabled 0
set skipped [open $::env(REPORTS_DIR)/synth_skipped_nets.txt w]
set disabled 0
foreach net [get_nets -hierarchical *] {
  set loads [llength [get_pins -quiet -of_objects $net -filter "direction == input"]]
  if {$loads < 400} {
    continue
  }
  set drivers [get_pins -quiet -of_objects $net -filter "direction == output"]
  set driver_name [expr {[llength $drivers] ? [get_full_name [lindex $drivers 0]] : "port"}]
  set tree [regexp {(^clk$|rst)} "[get_full_name $net] $driver_name"]
  if {!$tree} {
    foreach pin $drivers {
      foreach input [get_pins -quiet -of_objects [get_cells -of_objects $pin] -filter "direction == input"] {
        set source [get_nets -quiet -of_objects $input]
        if {$source ne "" && [regexp {rst} [get_full_name $source]]} {
          set tree 1
        }
      }
    }
  }
  puts $skipped "[get_full_name $net] loads $loads driver $driver_name [expr {$tree ? "skipped" : "timed"}]"
  if {$tree} {
    set pins [get_pins -quiet -of_objects $net -filter "direction == input"]
    set_disable_timing $pins
    incr disabled [llength $pins]
  }
}
puts $skipped "disabled load pins $disabled"
close $skipped

# sta reports slack in seconds
set summary [open $::env(REPORTS_DIR)/synth_slack.txt w]
foreach corner $::env(CORNERS) {
  foreach {check path_delay} {setup max hold min} {
    set slack [expr {[sta::worst_slack_scene $corner $path_delay] * 1e12}]
    puts $summary "$corner $check [format %.1f $slack]"

    # start and end of the worst path
    set ends [find_timing_paths -scenes $corner -path_delay $path_delay -group_path_count 1 \
      -sort_by_slack]
    if {[llength $ends] == 0} {
      error "no $check path at the $corner corner"
    }
    set worst [lindex $ends 0]
    set from [get_full_name [get_property $worst startpoint]]
    set to [get_full_name [get_property $worst endpoint]]
    puts $summary "$corner ${check}_path $from $to"

    # worst path from or to a port of the design
    # Each search frees the paths of the one before, so every result is read
    # before the next search.
    set port_worst ""
    foreach side {-from -to} ports [list [all_inputs -no_clocks] [all_outputs]] {
      foreach end [find_timing_paths -scenes $corner -path_delay $path_delay $side $ports \
        -group_path_count 1 -sort_by_slack] {
        set slack [get_property $end slack]
        if {$port_worst eq "" || $slack < [lindex $port_worst 0]} {
          set port_worst [list $slack [get_full_name [get_property $end startpoint]] \
            [get_full_name [get_property $end endpoint]]]
        }
      }
    }
    if {$port_worst eq ""} {
      error "no $check path at a port at the $corner corner"
    }
    lassign $port_worst slack from to
    puts $summary "$corner port_$check [format %.1f $slack]"
    puts $summary "$corner port_${check}_path $from $to"

    report_checks -scenes $corner -path_delay $path_delay -group_path_count 20 \
      -format summary > $::env(REPORTS_DIR)/synth_${corner}_${check}_paths.rpt
    report_checks -scenes $corner -path_delay $path_delay -group_path_count 3 \
      -fields {fanout capacitance slew} > $::env(REPORTS_DIR)/synth_${corner}_${check}.rpt
  }
}
close $summary
