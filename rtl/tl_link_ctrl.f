-f rtl/common.f
rtl/tl_pkg.sv
rtl/tl_link_ctrl.sv
