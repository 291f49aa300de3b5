-f rtl/common.f
rtl/tl_pkg.sv
rtl/tl_target_pkg.sv
rtl/tl_target_inbound.sv
rtl/tl_target_issue.sv
rtl/tl_target_slots.sv
rtl/tl_target_complete.sv
rtl/tl_target_rsp.sv
rtl/tl_target.sv
