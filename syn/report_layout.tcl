source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# parasitics as extracted by the final report, all corners
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "no extracted parasitics in $spef"
}
read_spef $spef
set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1

set summary [open $::env(REPORTS_DIR)/pnr_summary.txt w]

# cells and area
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set type [[$inst getMaster] getType]
  if {$type eq "BLOCK"} {
    incr macros
  } elseif {![string match "CORE_*" $type] && ![string match "ENDCAP*" $type]} {
    incr cells
  }
}
puts $summary "cells $cells"
puts $summary "macros $macros"
set core [$block getCoreArea]
puts $summary "core_area [format %.1f [expr {[$core dx] * [$core dy] / pow([$block getDbUnitsPerMicron], 2)}]]"
puts $summary "design_area [format %.1f [expr {[rsz::design_area] * 1e12}]]"
puts $summary "utilization [format %.1f [expr {100.0 * [rsz::utilization]}]]"

# smallest gap between any two core macros of the island
set cores {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] eq "cw_core"} {
    lappend cores [$inst getBBox]
  }
}
if {[llength $cores] >= 2} {
  set gap {}
  for {set i 0} {$i < [llength $cores]} {incr i} {
    for {set j [expr {$i + 1}]} {$j < [llength $cores]} {incr j} {
      set first [lindex $cores $i]
      set second [lindex $cores $j]
      set dx [expr {max(0, max([$second xMin] - [$first xMax], [$first xMin] - [$second xMax]))}]
      set dy [expr {max(0, max([$second yMin] - [$first yMax], [$first yMin] - [$second yMax]))}]
      set pair [expr {hypot($dx, $dy) / [$block getDbUnitsPerMicron]}]
      if {$gap eq "" || $pair < $gap} {
        set gap $pair
      }
    }
  }
  puts $summary "core_distance [format %.1f $gap] $::env(CW_CORE_DISTANCE_MIN)"
} elseif {[llength $cores] != 0} {
  error "one core macro, expected two or three"
}

# signal nets with two or more pins and no wire are unrouted
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "unrouted net [$net getName]"
  } else {
    incr routed
  }
}
puts $summary "nets_routed $routed"
puts $summary "nets_unrouted $unrouted"

# the router writes every remaining violation to its report
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_file]} {
  error "no router violation report $drc_file"
}
set stream [open $drc_file]
set violations [regexp -all -line {^\s*violation type} [read $stream]]
close $stream
puts $summary "drc $violations"

# and the last count in its log must agree
set route_log $::env(LOG_DIR)/5_2_route.log
if {![file exists $route_log]} {
  error "no detailed route log $route_log"
}
set stream [open $route_log]
set counts [regexp -all -inline -line {Number of violations = (\d+)} [read $stream]]
close $stream
if {[llength $counts] == 0} {
  error "no violation count in $route_log"
}
puts $summary "drc_log [lindex $counts end]"

# worst slack comes in seconds, total negative slack in the library unit (ps)
foreach corner $::env(CORNERS) {
  foreach {check path_delay} {setup max hold min} {
    set slack [expr {[sta::worst_slack_scene $corner $path_delay] * 1e12}]
    set tns [sta::total_negative_slack -scene $corner -$path_delay]
    puts $summary "$corner $check [format %.1f $slack] [format %.1f $tns]"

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

    report_checks -scenes $corner -path_delay $path_delay -group_path_count 3 \
      -fields {fanout capacitance slew} > $::env(REPORTS_DIR)/pnr_${corner}_${check}.rpt
  }
}
close $summary
