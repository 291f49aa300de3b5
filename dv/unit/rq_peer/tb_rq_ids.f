-f rtl/common.f
rtl/tl_pkg.sv
rtl/tl_req_queue_ids.sv
-f rtl/macros.f
dv/unit/rq_peer/tb_rq_ids.sv
