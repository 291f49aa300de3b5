# Port delays follow the insertion delay of the unit's clock tree
align_virtual_clocks -follow
