-f rtl/tl_req_queue.f
-f rtl/macros.f
+incdir+dv/unit/req_queue
dv/unit/rq_peer/tb_rq_peer.sv
