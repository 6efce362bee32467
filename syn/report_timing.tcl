source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# sta reports slack in seconds
set summary [open $::env(REPORTS_DIR)/synth_slack.txt w]
foreach corner $::env(CORNERS) {
  foreach {check path_delay} {setup max hold min} {
    set slack [expr {[sta::worst_slack_scene $corner $path_delay] * 1e12}]
    puts $summary "$corner $check [format %.1f $slack]"
    report_checks -scenes $corner -path_delay $path_delay -group_path_count 20 \
      -format summary > $::env(REPORTS_DIR)/synth_${corner}_${check}_paths.rpt
    report_checks -scenes $corner -path_delay $path_delay -group_path_count 3 \
      -fields {fanout capacitance slew} > $::env(REPORTS_DIR)/synth_${corner}_${check}.rpt
  }
}
close $summary
