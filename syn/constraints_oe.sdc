# amb_oe at 312.5 MHz, times in ps

set clk_period 3200
set io_max [expr {$clk_period * 0.2}]
# Inputs assume data changes no earlier than io_min after the edge, and outputs give the
# same: their minimum delay of -io_min is a hold requirement of +io_min at the port.
set io_min 50

create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min [expr {-$io_min}] [all_outputs]

# rst_n reaches only the reset synchronizer
set_false_path -from [get_ports rst_n]
