-f rtl/common.f
rtl/tl_pkg.sv
rtl/tl_flit_pack_pkg.sv
rtl/tl_flit_pack_wide_fifo.sv
rtl/tl_flit_pack_fetch.sv
rtl/tl_flit_pack_msg.sv
rtl/tl_flit_pack_beat.sv
rtl/tl_flit_pack.sv
