+incdir+rtl/common
rtl/tl_pkg.sv
rtl/tl_req_queue_ids.sv
dv/unit/rq_peer/tb_rq_ids.sv
