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

# Data ports need a minimum and a maximum delay at both edges. The delays in effect are
# read back from write_sdc, which gives each port on a line of its own.
proc port_delay_keys {direction args} {
  set edges {rise fall}
  set limits {min max}
  foreach arg [lrange $args 0 end-1] {
    switch -- $arg {
      -rise { set edges rise }
      -fall { set edges fall }
      -min { set limits min }
      -max { set limits max }
    }
  }
  set keys {}
  foreach object [lindex $args end] {
    foreach edge $edges {
      foreach limit $limits {
        lappend keys [list $direction [get_full_name $object] $edge $limit]
      }
    }
  }
  return $keys
}

set port_sdc [file join $::env(REPORTS_DIR) 6_finish_ports.sdc]
write_sdc -no_timestamp $port_sdc
set file [open $port_sdc]
set text [string map [list "\\\n" " "] [read $file]]
close $file
file delete $port_sdc

set delays [dict create]
foreach line [split $text "\n"] {
  if {[regexp {^set_(input|output)_delay (.*)$} $line -> direction rest]} {
    foreach key [eval [list port_delay_keys $direction] $rest] {
      dict set delays $key 1
    }
  }
}

set missing 0
foreach {direction ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    set lacks {}
    foreach limit {min max} {
      foreach edge {rise fall} {
        if {![dict exists $delays [list $direction $name $edge $limit]]} {
          lappend lacks "$edge $limit"
        }
      }
    }
    if {[llength $lacks] > 0} {
      puts $report "port $name $direction delay lacks [join $lacks {, }]"
      incr missing
    }
  }
}
puts $report "ports without min and max delay $missing"
close $report
