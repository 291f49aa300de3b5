# Added for synthesis only

# The reset net is not buffered before placement, so its timing is left to the layout, which
# times it from syn/pnr/top.sdc (make pnr-top) and syn/pnr/unit.sdc (make pnr) with no exception.
set_false_path -from [get_ports rst_ni]

# Synthesis sizes every path only until it meets the clock, so without a margin all long paths
# end a few tens of picoseconds short of the edge. We ask for 10% of the period, which placement
# and routing will use up. The slack that synthesis reports is the margin beyond these 222 ps.
set_clock_uncertainty -setup 222 [get_clocks clk]
