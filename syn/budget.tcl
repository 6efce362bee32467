# usage: sta -no_init -exit budget.tcl
# environment: CW_BUDGET_LIBS (slow corner libraries), CW_BUDGET_RESULTS (synthesis results),
# CW_BUDGET_DIR (output folder), CW_BUDGET_UNITS (laid-out units), CW_ROOT, DESIGN_NAME
foreach name {CW_BUDGET_LIBS CW_BUDGET_RESULTS CW_BUDGET_DIR CW_BUDGET_UNITS CW_ROOT DESIGN_NAME} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "budget: $name is not set"
  }
}
set results $::env(CW_BUDGET_RESULTS)
set out_dir $::env(CW_BUDGET_DIR)
set units $::env(CW_BUDGET_UNITS)
file mkdir $out_dir

foreach lib $::env(CW_BUDGET_LIBS) {
  read_liberty $lib
}
read_verilog $results/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $results/1_synth.sdc
set period [get_property [get_clocks clk] period]
set default_point [expr {0.5 * $period}]

# same exceptions as the synthesis timing report
# The arcs out of the load pins of a reset net are disabled, so neither its
# delay nor its slew reaches a path.
set sta_recovery_removal_checks_enabled 0
set disabled 0
set tree_drivers [dict create]
set skipped [open $out_dir/skipped_nets.txt w]
set seen [dict create]
foreach net [get_nets -hierarchical *] {
  set drivers [sta::net_driver_pins $net]
  if {[llength $drivers] != 1} {
    continue
  }
  set driver [lindex $drivers 0]
  set driver_name [get_full_name $driver]
  if {[dict exists $seen $driver_name]} {
    continue
  }
  dict set seen $driver_name 1
  set loads [llength [sta::net_load_pins $net]]
  if {$loads < 400} {
    continue
  }
  set top_net [sta::Net_highest_connected_net $net]
  set tree [regexp {(^clk$|rst)} "[get_full_name $top_net] [get_full_name $net] $driver_name"]
  if {!$tree && ![get_property $driver is_port]} {
    foreach input [get_pins -quiet -of_objects [get_cells -of_objects $driver] -filter "direction == input"] {
      set source [get_nets -quiet -of_objects $input]
      if {$source ne "" && [regexp {rst} [get_full_name [sta::Net_highest_connected_net $source]]]} {
        set tree 1
      }
    }
  }
  puts $skipped "[get_full_name $top_net] loads $loads driver $driver_name [expr {$tree ? "skipped" : "timed"}]"
  if {$tree} {
    set pins [sta::net_load_pins $net]
    set_disable_timing $pins
    incr disabled [llength $pins]
    dict set tree_drivers $driver_name 1
  }
}
puts $skipped "disabled load pins $disabled"
close $skipped

# boundary point of a port net
# The slack of the worst path through the net is shared in proportion to the
# delay on either side, so the point is the arrival scaled by T / (T - slack).
# A net without a timed path takes the default point, and a clock, a constant
# or an unconnected net takes none.
proc net_point {net} {
  global period tree_drivers
  if {$net eq ""} {
    return none
  }
  set drivers [sta::net_driver_pins $net]
  if {[llength $drivers] != 1} {
    return none
  }
  set driver [lindex $drivers 0]
  set loads [sta::net_load_pins $net]
  if {$loads eq "" || [sta::is_clock $driver]} {
    return none
  }
  if {![get_property $driver is_port] &&
      [get_pins -quiet -of_objects [get_cells -of_objects $driver] -filter "direction == input"] eq ""} {
    return none
  }
  if {[dict exists $tree_drivers [get_full_name $driver]]} {
    return default
  }
  set slack [get_property $driver slack_max]
  if {![string is double -strict $slack] || abs($slack) > 1e6} {
    return default
  }
  set arrival [expr {max([get_property $driver arrival_max_rise], [get_property $driver arrival_max_fall])}]

  # The island's own ports have a fixed budget on the far side, so the unit
  # behind them takes all of the slack.
  set island_loads 1
  foreach load $loads {
    if {![get_property $load is_port]} {
      set island_loads 0
    }
  }
  if {[get_property $driver is_port]} {
    set point $arrival
  } elseif {$island_loads} {
    set point [expr {$arrival + $slack}]
  } elseif {$period - $slack <= 0} {
    set point $period
  } else {
    set point [expr {$arrival * $period / ($period - $slack)}]
  }
  set point [expr {min($period, max(0.0, $point))}]
  return [list $point $arrival $slack [get_full_name $driver]]
}

# points of every unit instance port
set points [dict create]
set defaults [dict create]
set instances [dict create]
set entries {}
set wires [open $out_dir/ports.txt w]
foreach cell [get_cells -hierarchical -filter "is_hierarchical == 1" *] {
  if {![regexp {^([^$]+)} [get_property $cell ref_name] -> unit] || [lsearch -exact $units $unit] < 0} {
    continue
  }
  set instance [get_full_name $cell]
  dict lappend instances $unit $instance
  foreach pin [get_pins -of_objects $cell] {
    set direction [get_property $pin direction]
    set port [get_name $pin]
    set net [get_nets -quiet -of_objects $pin]
    set drivers [expr {$net eq "" ? {} : [sta::net_driver_pins $net]}]
    set driver [expr {[llength $drivers] == 1 ? [get_full_name [lindex $drivers 0]] : "-"}]
    set point [net_point $net]
    set key [list $unit $port]
    if {[llength $point] == 1} {
      puts $wires "$instance $unit $port $direction $driver $point"
      lappend entries [list $instance $unit $port $direction $driver]
      if {$point eq "default"} {
        dict lappend defaults $key $direction
      }
      continue
    }
    lassign $point value arrival slack
    puts $wires [format "%s %s %s %s %s %.1f %.1f %.1f" $instance $unit $port $direction $driver $value $arrival $slack]
    lappend entries [list $instance $unit $port $direction $driver $value $arrival $slack]
    if {![dict exists $points $key]} {
      dict set points $key [list $direction $value]
    } elseif {$direction eq "input"} {
      dict set points $key [list $direction [expr {max($value, [lindex [dict get $points $key] 1])}]]
    } else {
      dict set points $key [list $direction [expr {min($value, [lindex [dict get $points $key] 1])}]]
    }
  }
}
close $wires

# An input takes the latest point over the unit's instances and an output the
# earliest, so every instance's wires still add up. An instance without a timed
# path on the port counts with the default point, which its neighbour keeps.
dict for {key directions} $defaults {
  if {![dict exists $points $key]} {
    continue
  }
  lassign [dict get $points $key] direction value
  if {$direction eq "input"} {
    dict set points $key [list $direction [expr {max($value, $default_point)}]]
  } else {
    dict set points $key [list $direction [expr {min($value, $default_point)}]]
  }
}

# one fragment per unit
foreach unit $units {
  if {![dict exists $instances $unit]} {
    error "budget: no instance of $unit in $::env(DESIGN_NAME)"
  }
  set fragment [open $out_dir/$unit.sdc w]
  puts $fragment "# [llength [dict get $instances $unit]] instances in $::env(DESIGN_NAME), period [format %g $period] ps"
  foreach key [lsort -dictionary [dict keys $points [list $unit *]]] {
    lassign [dict get $points $key] direction value
    set port [lindex $key 1]
    if {$direction eq "input"} {
      puts $fragment [format "set_input_delay -clock clk_io -max %.1f \[get_ports {%s}\]" $value $port]
    } else {
      puts $fragment [format "set_output_delay -clock clk_io -max %.1f \[get_ports {%s}\]" \
        [expr {$period - $value}] $port]
    }
  }
  close $fragment
}

# slack left to each side after the instances are merged
set upstream_share ""
set downstream_share ""
foreach entry $entries {
  if {[llength $entry] < 8} {
    continue
  }
  lassign $entry instance unit port direction driver value arrival slack
  set merged [lindex [dict get $points [list $unit $port]] 1]
  if {$direction eq "output"} {
    set share [list [expr {$merged - $arrival}] "$instance/$port"]
    if {$upstream_share eq "" || [lindex $share 0] < [lindex $upstream_share 0]} {
      set upstream_share $share
    }
  } else {
    set share [list [expr {$arrival + $slack - $merged}] "$instance/$port"]
    if {$downstream_share eq "" || [lindex $share 0] < [lindex $downstream_share 0]} {
      set downstream_share $share
    }
  }
}

# port delays that a unit's own constraints give it
# The unit's SDC is evaluated with its fragment in a child interpreter whose
# commands only record the delays, so the check reads the same file the layout does.
proc unit_delays {unit fragment} {
  set child [interp create]
  $child eval {
    array set delay {}
    set latency {}
    proc current_design {args} {}
    proc create_clock {args} {}
    proc all_inputs {args} { return @input }
    proc all_outputs {args} { return @output }
    proc get_ports {args} { return [lindex $args end] }
    proc get_clocks {args} { return [lindex $args end] }
    proc set_clock_latency {args} { lappend ::latency $args }
    proc record {kind args} {
      set clock ""
      set bounds {}
      set rest {}
      for {set i 0} {$i < [llength $args]} {incr i} {
        set word [lindex $args $i]
        switch -- $word {
          -clock { set clock [lindex $args [incr i]] }
          -max { lappend bounds max }
          -min { lappend bounds min }
          default { lappend rest $word }
        }
      }
      if {[llength $rest] != 2 || [llength $bounds] > 1} {
        error "unparsed $kind $args"
      }
      if {$bounds eq ""} {
        set bounds {max min}
      }
      lassign $rest value targets
      foreach bound $bounds {
        foreach target $targets {
          set ::delay($kind,$bound,$target) [list $clock $value]
        }
      }
    }
    proc set_input_delay {args} { record input {*}$args }
    proc set_output_delay {args} { record output {*}$args }
  }
  set ::env(DESIGN_NAME) $unit
  set ::env(CW_BUDGET_SDC) $fragment
  $child eval [list source $::env(CW_ROOT)/syn/constraint.sdc]
  set result [list [$child eval {array get delay}] [$child eval {set latency}]]
  interp delete $child
  unset ::env(CW_BUDGET_SDC)
  return $result
}

proc port_delay {delays kind bound port} {
  foreach target [list $port @$kind] {
    if {[dict exists $delays $kind,$bound,$target]} {
      return [dict get $delays $kind,$bound,$target]
    }
  }
  error "no $bound $kind delay for $port"
}

set top_design $::env(DESIGN_NAME)
set unit_constraints [dict create]
foreach unit $units {
  lassign [unit_delays $unit $out_dir/$unit.sdc] delays latency
  if {$latency ne ""} {
    error "budget: $unit constraints set a clock latency: $latency"
  }
  dict set unit_constraints $unit $delays
}
set ::env(DESIGN_NAME) $top_design

# both ends of every wire between two units
set ends [dict create]
foreach entry $entries {
  lassign $entry instance unit port direction driver
  if {$driver ne "-"} {
    dict lappend ends $driver [list $instance $unit $port $direction]
  }
}
set checked 0
set equal 0
set failures 0
set report [open $out_dir/check.txt w]
dict for {driver list} $ends {
  set outputs [lsearch -all -inline -index 3 $list output]
  set inputs [lsearch -all -inline -index 3 $list input]
  foreach upstream $outputs {
    lassign $upstream up_instance up_unit up_port
    set up_delays [dict get $unit_constraints $up_unit]
    foreach downstream $inputs {
      lassign $downstream down_instance down_unit down_port
      set down_delays [dict get $unit_constraints $down_unit]
      lassign [port_delay $up_delays output max $up_port] up_clock up_max
      lassign [port_delay $up_delays output min $up_port] up_min_clock up_min
      lassign [port_delay $down_delays input max $down_port] down_clock down_max
      lassign [port_delay $down_delays input min $down_port] down_min_clock down_min
      set required [expr {$period - $up_max}]
      set several [expr {[llength [dict get $instances $up_unit]] > 1 || [llength [dict get $instances $down_unit]] > 1}]
      set problems {}
      if {[lsort -unique [list $up_clock $up_min_clock $down_clock $down_min_clock]] ne "clk_io"} {
        lappend problems "clocks $up_clock $up_min_clock $down_clock $down_min_clock"
      }
      if {abs(-$up_min - $down_min) > 0.05} {
        lappend problems "hold [expr {-$up_min}] against $down_min"
      }
      if {$required > $down_max + 0.05 || (!$several && abs($required - $down_max) > 0.05)} {
        lappend problems "setup required $required against arrival $down_max"
      }
      if {abs($required - $down_max) <= 0.05} {
        incr equal
      }
      incr checked
      if {$problems ne ""} {
        incr failures
        puts $report "fail $up_instance/$up_port to $down_instance/$down_port: [join $problems {, }]"
      }
    }
  }
}
close $report

set summary [open $out_dir/summary.txt w]
set all_ports [dict create]
foreach entry $entries {
  dict set all_ports [lrange $entry 1 2] 1
}
puts $summary "unit_ports_derived [llength [dict keys $points]]"
puts $summary "unit_ports_default [expr {[dict size $all_ports] - [dict size $points]}]"
set derived 0
foreach entry $entries {
  incr derived [expr {[llength $entry] == 8}]
}
puts $summary "instance_ports_derived $derived"
puts $summary "instance_ports_default [expr {[llength $entries] - $derived}]"
puts $summary "wires $checked"
puts $summary "wires_equal $equal"
puts $summary "wires_failed $failures"
foreach {name share} [list upstream_share $upstream_share downstream_share $downstream_share] {
  if {$share eq ""} {
    error "budget: no derived point on any $name side"
  }
  puts $summary [format "%s %.1f %s" $name {*}$share]
}
close $summary
puts "budget: [llength [dict keys $points]] unit ports with a derived point, $checked wires checked, $failures failed"
if {$failures} {
  error "budget: the two ends of $failures wires do not add up, see $out_dir/check.txt"
}
