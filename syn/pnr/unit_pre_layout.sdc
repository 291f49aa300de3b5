# Added for synthesis only

# The reset input has no buffer tree before placement, so synthesis times data pins only and
# the layout flow, which reads unit.sdc alone, times the reset once its tree is built.
set_false_path -from [get_ports rst_ni]
