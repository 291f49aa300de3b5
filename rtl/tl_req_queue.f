-f rtl/common.f
rtl/tl_pkg.sv
rtl/tl_req_queue.sv
