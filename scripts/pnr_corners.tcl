# Final-report hook (POST_FINAL_REPORT_TCL) writing 6_finish_corners.rpt for pnr_report.py

# The flow's own report_tns and report_wns take the worst of all corners, so we ask each
# scene separately.
set report [open [file join $::env(REPORTS_DIR) 6_finish_corners.rpt] w]

foreach name [sta::scenes] {
  set scene [sta::find_scene $name]
  foreach {check min_max} {setup max hold min} {
    set worst [sta::worst_slack_scene $scene $min_max]
    set wns [expr {$worst < 0 ? $worst : 0.0}]
    set tns [sta::total_negative_slack_scene_cmd $scene $min_max]
    puts $report [format "corner %s %s ws %s wns %s tns %s" $name $check \
      [sta::format_time $worst 4] [sta::format_time $wns 4] [sta::format_time $tns 4]]
  }
}

# Signal nets with two or more terminals need a wire
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  set type [$net getSigType]
  if { $type eq "POWER" || $type eq "GROUND" || [$net isSpecial] } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "nets routed $routed unrouted $unrouted"
close $report
