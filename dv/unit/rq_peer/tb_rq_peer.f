-f rtl/tl_req_queue.f
-f rtl/macros.f
dv/unit/rq_peer/tb_rq_peer.sv
