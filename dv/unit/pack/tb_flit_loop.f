-f rtl/macros.f
-f rtl/common.f
rtl/tl_pkg.sv
rtl/tl_flit_pack_wide_fifo.sv
rtl/tl_flit_pack.sv
rtl/tl_flit_unpack.sv
dv/unit/pack/tb_flit_loop.sv
