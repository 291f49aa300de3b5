# Timing constraints of every unit laid out on its own (ASAP7 time unit: ps)

# 450 MHz, rounded down to whole picoseconds as in the top-level constraints
set clock_period 2220

create_clock -name clk -period $clock_period [get_ports clk_i]

# Ports are timed against a virtual copy of the clock. The layout gives it the insertion delay of
# the unit's own tree, because the neighbours' flip-flops hang on the same tree at the top level.
# Against the ideal clock a unit with a deep tree (several hundred ps) would pad every input for
# hold that is not needed there.
create_clock -name clk_ports -period $clock_period

# By default a port gives the far side 30 % of the cycle (666 ps) for its clock-to-q, logic and
# wire before an input arrives, and likewise for its logic and setup after an output leaves. That
# holds for ports that sit close to a register on at least one side.
set port_delay_max [expr {$clock_period * 0.30}]

# For hold we assume the quickest far side: a flip-flop with a buffer and a short wire, about
# 110 ps at the fast corner. An input then changes no earlier than 110 ps after the edge, and an
# output still has 110 ps of the far side's path in front of the far flip-flop.
set port_delay_min [expr {$clock_period * 0.05}]

set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay -max $port_delay_max -clock clk_ports $data_inputs
set_input_delay -min $port_delay_min -clock clk_ports $data_inputs
set_output_delay -max $port_delay_max -clock clk_ports [all_outputs]
set_output_delay -min $port_delay_min -clock clk_ports [all_outputs]

# The grant path keeps to these budgets too. The scheduler decides from registers only (the request
# queue's heads, the tracker's fit flags, tag and ready levels, and its own state), so its inputs
# leave a register early in the cycle and its deep logic sits between its input ports and the
# grant. Every unit that reads the grant either registers it first or puts only a shallow select in
# front of its flip-flops, which is what the default share on the reading side stands for.
