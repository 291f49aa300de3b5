-f rtl/common.f
rtl/tl_pkg.sv
rtl/tl_ingress_pkg.sv
rtl/tl_ingress_split.sv
rtl/tl_ingress_wdata.sv
rtl/tl_ingress_rsp.sv
rtl/tl_ingress.sv
rtl/tl_req_queue_pkg.sv
rtl/tl_req_queue_space.sv
rtl/tl_req_queue_lists.sv
rtl/tl_req_queue_peer.sv
rtl/tl_req_queue_defer.sv
rtl/tl_req_queue_ids.sv
rtl/tl_req_queue_free.sv
rtl/tl_req_queue_store.sv
rtl/tl_req_queue.sv
rtl/tl_sched_pkg.sv
rtl/tl_sched_rates.sv
rtl/tl_sched_heads.sv
rtl/tl_sched_defer.sv
rtl/tl_sched_drr.sv
rtl/tl_sched_grant.sv
rtl/tl_sched.sv
rtl/tl_watchdog.sv
rtl/tl_cc_peer.sv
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
rtl/tl_fit_check.sv
rtl/tl_flit_pack_pkg.sv
rtl/tl_flit_pack_wide_fifo.sv
rtl/tl_flit_pack_fetch.sv
rtl/tl_flit_pack_msg.sv
rtl/tl_flit_pack_beat.sv
rtl/tl_flit_pack.sv
rtl/tl_flit_unpack.sv
rtl/tl_retry_tx.sv
rtl/tl_retry_rx.sv
rtl/tl_retry.sv
rtl/tl_link_ctrl.sv
rtl/tl_target_pkg.sv
rtl/tl_target_inbound.sv
rtl/tl_target_issue.sv
rtl/tl_target_slots.sv
rtl/tl_target_complete.sv
rtl/tl_target_rsp.sv
rtl/tl_target.sv
rtl/tl_csr_status.sv
rtl/tl_csr.sv
rtl/tl_top.sv
