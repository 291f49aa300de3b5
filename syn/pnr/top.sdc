# Timing constraints of the whole block in layout (ASAP7 time unit: ps)

set clock_period 2220

create_clock -name clk -period $clock_period [get_ports clk_i]

# The block's ports are timed against a virtual copy of the clock, which the layout gives the
# insertion delay of the block's own tree. The logic on the far side hangs on the same tree, so
# against the ideal clock every input would be padded for hold by the full tree delay.
create_clock -name clk_ports -period $clock_period

# Far side: 30 % of the cycle for setup, and 5 % (a flip-flop and a short wire) for hold
set port_delay_max [expr {$clock_period * 0.30}]
set port_delay_min [expr {$clock_period * 0.05}]

set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay -max $port_delay_max -clock clk_ports $data_inputs
set_input_delay -min $port_delay_min -clock clk_ports $data_inputs
set_output_delay -max $port_delay_max -clock clk_ports [all_outputs]
set_output_delay -min $port_delay_min -clock clk_ports [all_outputs]
