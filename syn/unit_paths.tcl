# Worst setup paths between the units of a globally placed block, at the WC corner

foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_db $::env(PLACED_ODB)
read_sdc $::env(PLACED_SDC)
source $::env(PLATFORM_DIR)/setRC.tcl
set_dont_use $::env(DONT_USE_CELLS)
set path_count 20

estimate_parasitics -placement
set unrepaired [sta::time_sta_ui [sta::worst_slack_cmd max]]

# Global placement leaves high-fanout nets and long wires unbuffered, and their slews would
# swamp the wire delay we are after. We buffer them as the flow's resize step does, in
# memory only.
repair_design
estimate_parasitics -placement

# A cell's unit is the instance it was flattened out of, the first part of its name.
# Synthesis numbers combinational cells at the top level, so only registers and macros keep
# their unit's name, which is enough for path start and end points.
proc unit_of {name} {
  if {[regexp {^\\?([A-Za-z][A-Za-z0-9_]*(?:\\?\[[0-9]+\\?\])?)[./]} $name -> unit]} {
    return $unit
  }
  return top
}

proc pin_unit {pin} {
  return [unit_of [regsub {/[^/]+$} [get_full_name $pin] ""]]
}

set members [dict create]
foreach cell [get_cells *] {
  dict lappend members [unit_of [get_full_name $cell]] $cell
}

# Worst path to every endpoint outside the unit, one search per unit
set paths {}
foreach from [lsort [dict keys $members]] {
  set others {}
  dict for {unit cells} $members {
    if {$unit ne $from} {
      lappend others {*}$cells
    }
  }
  if {$others eq {}} {
    continue
  }
  foreach path_end [find_timing_paths -path_delay max -from [dict get $members $from] \
      -to $others -group_path_count 10000000 -endpoint_path_count 1 -sort_by_slack] {
    set start [get_property $path_end startpoint]
    set end [get_property $path_end endpoint]
    lappend paths [list [get_property $path_end slack] [pin_unit $start] [pin_unit $end] \
      [get_full_name $start] [get_full_name $end]]
  }
}
if {$paths eq {}} {
  error "unit paths: no timed path runs between two units"
}
set paths [lsort -real -index 0 $paths]

# Report
set report [open $::env(REPORT) w]
proc say {text} {
  puts $::report $text
  puts $text
}

say "Setup at the WC corner after global placement, with placement parasitics, in ps"
say [format "Worst setup slack of the block %.1f before repair_design, %.1f after" \
  $unrepaired [sta::time_sta_ui [sta::worst_slack_cmd max]]]
say "Units: [lsort [dict keys $members]]"
say ""
say "Worst $path_count paths between units"
say [format "%8s  %-20s %-20s %s" slack from to "startpoint -> endpoint"]
foreach path [lrange $paths 0 [expr {$path_count - 1}]] {
  lassign $path slack from to start end
  say [format "%8.1f  %-20s %-20s %s -> %s" $slack $from $to $start $end]
}

set pairs [dict create]
foreach path $paths {
  lassign $path slack from to
  dict lappend pairs [list $from $to] $slack
}
set rows {}
dict for {key slacks} $pairs {
  set failing [llength [lsearch -all -regexp $slacks {^-}]]
  lappend rows [list [lindex $slacks 0] {*}$key [llength $slacks] $failing]
}
say ""
say "Worst slack per unit pair"
say [format "%8s  %-20s %-20s %9s %8s" slack from to endpoints failing]
foreach row [lsort -real -index 0 $rows] {
  say [format "%8.1f  %-20s %-20s %9d %8d" {*}$row]
}
close $report
