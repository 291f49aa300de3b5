-f rtl/common.f
rtl/tl_pkg.sv
rtl/tl_tracker_pkg.sv
rtl/tl_tracker_chain.sv
rtl/tl_tracker_arrival.sv
rtl/tl_tracker_release.sv
rtl/tl_tracker_port.sv
rtl/tl_tracker_write.sv
rtl/tl_tracker_grant.sv
rtl/tl_tracker_send.sv
rtl/tl_tracker_flush.sv
rtl/tl_tracker_port_arb.sv
rtl/tl_tracker.sv
