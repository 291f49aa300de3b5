-f rtl/macros.f
-f rtl/common.f
rtl/tl_pkg.sv
rtl/tl_req_queue_pkg.sv
rtl/tl_req_queue_space.sv
rtl/tl_req_queue_lists.sv
rtl/tl_req_queue.sv
rtl/tl_sched_rates.sv
rtl/tl_sched.sv
rtl/tl_watchdog.sv
rtl/tl_cc.sv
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
dv/unit/grant_path/grant_path_units.sv
dv/unit/grant_path/tb_grant_path.sv
