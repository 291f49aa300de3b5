-f rtl/common.f
rtl/tl_pkg.sv
rtl/tl_link_ctrl.sv
dv/unit/link_ctrl/tb_link_ctrl.sv
