# amb_t2t at 312.5 MHz, times in ps

set clk_period 3200
set io_max [expr {$clk_period * 0.2}]
# Every input assumes that its data changes no earlier than io_min after the edge, so every
# output is given a minimum delay of -io_min: a hold requirement of +io_min at the port.
# The two add up at each boundary between units and at the block ports.
set io_min 50

create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]

if {$::env(DESIGN_NAME) eq "amb_t2t"} {
  set_input_delay -clock clk -max $io_max $data_inputs
  set_input_delay -clock clk -min $io_min $data_inputs
  set_output_delay -clock clk -max $io_max [all_outputs]
  set_output_delay -clock clk -min [expr {-$io_min}] [all_outputs]

  # kill is asynchronous and enters a two-flop synchronizer, and rst_n only reaches the
  # asynchronous pins of the reset synchronizer. The synchronized reset tree starts at
  # flops and is timed like any other net, with recovery and removal checks.
  set_false_path -from [get_ports {kill rst_n}]
} else {
  # A unit laid out alone gets its share of each cross-unit path from the budget table.
  # Its rst_n is the synchronized reset, so it is timed. A port with no path through it
  # in the whole block keeps the block's own port delay. The flops at the far end of a
  # port sit on the same clock tree as this unit's own, so every port delay is counted
  # from a clock pin of this unit. With the clock propagated, an ideal port clock would
  # ask for hold buffers worth the whole clock insertion delay on every input.
  source $::env(AMB_BUDGETS)
  set budgets [dict get $amb_unit_budgets $::env(DESIGN_NAME)]
  # The reference is a flop, because the RAM macros are reached at other points of the tree
  foreach reference [all_registers -clock_pins] {
    if {[string match */CLK [get_full_name $reference]]} {
      break
    }
  }
  set ports_done {}
  foreach {port direction delay} $budgets {
    set objects [get_ports -quiet $port]
    if {[llength $objects] == 0} {
      set objects [get_ports -quiet "$port\[*\]"]
    }
    if {$direction eq "input"} {
      set_input_delay -clock clk -max $delay -reference_pin $reference $objects
    } else {
      set_output_delay -clock clk -max $delay -reference_pin $reference $objects
    }
    lappend ports_done $port
  }
  foreach port_object [concat $data_inputs [all_outputs]] {
    set name [regsub {\[[0-9]+\]$} [get_name $port_object] ""]
    if {[lsearch -exact $ports_done $name] < 0} {
      if {[get_property $port_object direction] eq "input"} {
        set_input_delay -clock clk -max $io_max -reference_pin $reference $port_object
      } else {
        set_output_delay -clock clk -max $io_max -reference_pin $reference $port_object
      }
    }
  }
  set_input_delay -clock clk -min $io_min -reference_pin $reference $data_inputs
  set_output_delay -clock clk -min [expr {-$io_min}] -reference_pin $reference [all_outputs]
}
