-f rtl/common.f
rtl/tl_pkg.sv
rtl/tl_req_queue_pkg.sv
rtl/tl_req_queue_space.sv
rtl/tl_req_queue_lists.sv
rtl/tl_req_queue_peer.sv
rtl/tl_req_queue_defer.sv
rtl/tl_req_queue_ids.sv
rtl/tl_req_queue_free.sv
rtl/tl_req_queue_store.sv
rtl/tl_req_queue.sv
