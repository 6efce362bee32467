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

# arrival and required time of a port net
# The result is the latest arrival at the net's driver and the required time
# there, with two flags for a net driven by an island port and a net that only
# feeds island ports. A net without a timed path is untimed, and a clock, a
# constant or an unconnected net gets nothing.
proc net_times {net} {
  global tree_drivers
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
    return untimed
  }
  set slack [get_property $driver slack_max]
  if {![string is double -strict $slack] || abs($slack) > 1e6} {
    return untimed
  }
  set arrival [expr {max([get_property $driver arrival_max_rise], [get_property $driver arrival_max_fall])}]
  set island_loads 1
  foreach load $loads {
    if {![get_property $load is_port]} {
      set island_loads 0
    }
  }
  return [list $arrival [expr {$arrival + $slack}] [get_property $driver is_port] $island_loads]
}

# point between an arrival and a required time
# The upstream side gets the slack in proportion to its delay, which is the
# arrival scaled by T / (T - slack), and at least the reserve where the slack
# allows. The share is worked out with ideal clocks, so without the reserve a
# flop-driven output would have no room for its own clock tree. The reserve
# covers the fault unit's tree (124 ps at the slow corner) and the output
# buffer that the layout adds, which 150 ps did not.
set reserve 200.0
proc split_point {arrival required} {
  global period reserve
  set slack [expr {$required - $arrival}]
  if {$period - $slack <= 0} {
    set share $slack
  } else {
    set share [expr {$arrival * $slack / ($period - $slack)}]
  }
  set point [expr {$arrival + max($share, min($reserve, $slack))}]
  return [expr {min($period, max(0.0, $point))}]
}

# figures of every unit instance port
set instances [dict create]
set entries {}
set all_entries {}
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
    set times [net_times $net]
    lappend all_entries [list $instance $unit $port $direction $driver]
    if {$times eq "none"} {
      puts $wires "$instance $unit $port $direction $driver none"
      continue
    }
    if {$times eq "untimed"} {
      puts $wires "$instance $unit $port $direction $driver untimed"
      lappend entries [list $instance $unit $port $direction $driver]
      continue
    }
    lassign $times arrival required
    puts $wires [format "%s %s %s %s %s %.1f %.1f" $instance $unit $port $direction $driver $arrival $required]
    lappend entries [list $instance $unit $port $direction $driver {*}$times]
  }
}
close $wires

# joint figures of a unit port over its instances
# A port takes the latest arrival and the earliest required time of its
# instances. An island port upstream or downstream counts only when it is so in
# every instance.
set joint [dict create]
set ports [dict create]
foreach entry $entries {
  lassign $entry instance unit port direction driver arrival required from_island to_island
  set key [list $unit $port]
  dict set ports $key $direction
  if {$arrival eq ""} {
    continue
  }
  if {![dict exists $joint $key]} {
    dict set joint $key [list $arrival $required $from_island $to_island]
    continue
  }
  lassign [dict get $joint $key] last_arrival last_required last_from last_to
  dict set joint $key [list [expr {max($arrival, $last_arrival)}] [expr {min($required, $last_required)}] \
    [expr {$from_island && $last_from}] [expr {$to_island && $last_to}]]
}

# own point of a unit port
# Behind an island port the far side has a fixed budget, so the unit takes all
# of the slack. A port without a timed path in any instance sits at half the
# period.
set points [dict create]
dict for {key direction} $ports {
  if {![dict exists $joint $key]} {
    dict set points $key $default_point
    continue
  }
  lassign [dict get $joint $key] arrival required from_island to_island
  if {$direction eq "input" && $from_island} {
    dict set points $key [expr {min($period, max(0.0, $arrival))}]
  } elseif {$direction eq "output" && $to_island} {
    dict set points $key [expr {min($period, max(0.0, $required))}]
  } else {
    dict set points $key [split_point $arrival $required]
  }
}

# wires between unit ports
# Every unit output on a net pairs with every unit input on it. A pair is timed
# if any of its nets is.
set pairs [dict create]
set on_net [dict create]
foreach entry $entries {
  lassign $entry instance unit port direction driver arrival
  if {$driver ne "-"} {
    dict lappend on_net $driver [list $unit $port $direction [expr {$arrival ne ""}]]
  }
}
dict for {driver list} $on_net {
  foreach upstream [lsearch -all -inline -index 2 $list output] {
    foreach downstream [lsearch -all -inline -index 2 $list input] {
      set pair [list [lrange $upstream 0 1] [lrange $downstream 0 1]]
      set timed [expr {[lindex $upstream 3] || [lindex $downstream 3]}]
      if {[dict exists $pairs $pair]} {
        set timed [expr {$timed || [dict get $pairs $pair]}]
      }
      dict set pairs $pair $timed
    }
  }
}

# point of every wire, and the ports at its ends
# A wire sits between the upstream port's latest arrival and the downstream
# port's earliest required time, which no other wire moves, so one pass
# settles every wire. An output then takes the earliest of its own point and
# its wires, and an input the latest, so both ends of every wire meet or
# leave a gap on the safe side. An untimed wire sits at half the period, moved
# into the range of its timed ends.
set impossible {}
set output_points [dict create]
set input_points [dict create]
dict for {pair timed} $pairs {
  lassign $pair upstream downstream
  set low [expr {[dict exists $joint $upstream] ? [lindex [dict get $joint $upstream] 0] : 0.0}]
  set high [expr {[dict exists $joint $downstream] ? [lindex [dict get $joint $downstream] 1] : $period}]
  if {$low > $high} {
    lappend impossible [format "%s/%s to %s/%s arrival %.1f required %.1f" {*}$upstream {*}$downstream $low $high]
  }
  if {$timed} {
    set point [split_point $low $high]
  } elseif {$low <= $high} {
    set point [expr {min($high, max($low, $default_point))}]
  } else {
    set point [split_point $low $high]
  }
  dict lappend output_points $upstream $point
  dict lappend input_points $downstream $point
}
dict for {key list} $output_points {
  dict set points $key [tcl::mathfunc::min [dict get $points $key] {*}$list]
}
dict for {key list} $input_points {
  dict set points $key [tcl::mathfunc::max [dict get $points $key] {*}$list]
}

# one fragment per unit
foreach unit $units {
  if {![dict exists $instances $unit]} {
    error "budget: no instance of $unit in $::env(DESIGN_NAME)"
  }
  set fragment [open $out_dir/$unit.sdc w]
  puts $fragment "# [llength [dict get $instances $unit]] instances in $::env(DESIGN_NAME), period [format %g $period] ps"
  foreach key [lsort -dictionary [dict keys $points [list $unit *]]] {
    set value [dict get $points $key]
    set port [lindex $key 1]
    if {[dict get $ports $key] eq "input"} {
      puts $fragment [format "set_input_delay -clock clk_io -max %.1f \[get_ports {%s}\]" $value $port]
    } else {
      puts $fragment [format "set_output_delay -clock clk_io -max %.1f \[get_ports {%s}\]" \
        [expr {$period - $value}] $port]
    }
  }
  close $fragment
}

# share of each unit port
# An output's share is its point less the latest arrival, and an input's the
# earliest required time less its point.
set negative [dict create]
set shares [open $out_dir/shares.txt w]
dict for {key values} $joint {
  lassign $values arrival required
  set point [dict get $points $key]
  if {[dict get $ports $key] eq "output"} {
    set share [expr {$point - $arrival}]
  } else {
    set share [expr {$required - $point}]
  }
  puts $shares [format "%s %s %s %.1f %.1f %.1f %.1f" {*}$key [dict get $ports $key] $arrival $required $point $share]
  if {$share < -0.05} {
    set unit [lindex $key 0]
    if {![dict exists $negative $unit]} {
      dict set negative $unit [list 0 $share [lindex $key 1]]
    }
    lassign [dict get $negative $unit] count worst worst_port
    if {$share < $worst} {
      set worst $share
      set worst_port [lindex $key 1]
    }
    dict set negative $unit [list [incr count] $worst $worst_port]
  }
}
close $shares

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

# both ends of every wire between two units, with or without a point
set ends [dict create]
foreach entry $all_entries {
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
      foreach {side key} [list $output_points [list $up_unit $up_port] $input_points [list $down_unit $down_port]] {
        if {[dict exists $side $key] && [llength [dict get $side $key]] > 1} {
          set several 1
        }
      }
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
set timed 0
foreach entry $entries {
  incr timed [expr {[llength $entry] > 5}]
}
puts $summary "unit_ports_timed [dict size $joint]"
puts $summary "unit_ports_untimed [expr {[dict size $ports] - [dict size $joint]}]"
puts $summary "instance_ports_timed $timed"
puts $summary "instance_ports_untimed [expr {[llength $entries] - $timed}]"
puts $summary "unit_wires [dict size $pairs]"
puts $summary "unit_wires_impossible [llength $impossible]"
foreach line $impossible {
  puts $summary "impossible $line"
}
puts $summary "wires $checked"
puts $summary "wires_equal $equal"
puts $summary "wires_failed $failures"
set total 0
foreach unit [lsort [dict keys $negative]] {
  lassign [dict get $negative $unit] count worst port
  puts $summary [format "negative_share %s %d worst %.1f %s" $unit $count $worst $port]
  incr total $count
}
puts $summary "negative_share_bits $total"
close $summary
puts "budget: [dict size $joint] timed unit ports, $checked wires checked, $failures failed"
if {$failures} {
  error "budget: the two ends of $failures wires do not add up, see $out_dir/check.txt"
}
