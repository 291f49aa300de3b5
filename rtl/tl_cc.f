-f rtl/common.f
rtl/tl_pkg.sv
rtl/tl_cc_peer.sv
rtl/tl_cc.sv
