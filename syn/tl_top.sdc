# Timing constraints of the endpoint (ASAP7 time unit: ps)

set clock_period 2220
set port_delay_max [expr {$clock_period * 0.3}]
set port_delay_min [expr {$clock_period * 0.05}]

create_clock -name clk -period $clock_period [get_ports clk_i]

# Ports are timed against the same clock on the far side
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay -max $port_delay_max -clock clk $data_inputs
set_input_delay -min $port_delay_min -clock clk $data_inputs
set_output_delay -max $port_delay_max -clock clk [all_outputs]
set_output_delay -min $port_delay_min -clock clk [all_outputs]
