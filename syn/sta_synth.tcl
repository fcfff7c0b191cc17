# Timing of the synthesized netlist before placement, with no wire load. Only data paths
# are timed: the synchronized reset (which also drives pready) reaches every flop through
# one unbuffered net until placement, so paths from it are left to make pnr.
set result $::env(SYNTH_RESULT)
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_db $result/1_synth.odb
read_sdc $result/1_synth.sdc
source $::env(PLATFORM_DIR)/setRC.tcl

set_false_path -from [get_cells {u_reset_sync.rst_n_sync*}]
repair_design
report_worst_slack -max -digits 1
report_tns -digits 1
report_checks -path_delay max -group_path_count 3 -digits 1

# Worst path ending in each unit named in STA_UNITS, at its flops or its RAM macros. The
# flops are matched on their full names, so that a module kept whole in synthesis counts
# with its unit.
if {[info exists ::env(STA_UNITS)]} {
  set data_pins {}
  foreach pin [all_registers -edge_triggered -data_pins] {
    if {[get_property $pin lib_pin_name] eq "D"} {
      lappend data_pins $pin
    }
  }
  foreach unit $::env(STA_UNITS) {
    set ends {}
    foreach pin $data_pins {
      if {[string match "$unit.*" [get_full_name $pin]]} {
        lappend ends $pin
      }
    }
    foreach macro [get_cells -quiet "$unit.*"] {
      if {[string match "fakeram*" [get_property $macro ref_name]]} {
        set ends [concat $ends [get_pins -quiet -of_objects $macro -filter "direction == input"]]
      }
    }
    if {[llength $ends] == 0} {
      puts "unit $unit: no endpoints found"
      exit 1
    }
    puts "unit $unit:"
    report_checks -path_delay max -to $ends -digits 1
  }
}
