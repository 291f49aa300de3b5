-f rtl/tl_req_queue.f
-f rtl/macros.f
+incdir+dv/unit/req_queue
dv/unit/req_queue/tb_req_queue.sv
