# Added for synthesis only

# The reset net is not buffered before placement, so its timing is left to the layout flow,
# which reads tl_top.sdc alone.
set_false_path -from [get_ports rst_ni]
