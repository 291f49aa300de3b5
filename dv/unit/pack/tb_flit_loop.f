-f rtl/macros.f
-f rtl/tl_flit_pack.f
rtl/tl_flit_unpack.sv
dv/unit/pack/tb_flit_loop.sv
