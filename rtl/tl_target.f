-f rtl/common.f
rtl/tl_pkg.sv
rtl/tl_target_pkg.sv
rtl/tl_target_inbound.sv
rtl/tl_target_rsp.sv
rtl/tl_target.sv
