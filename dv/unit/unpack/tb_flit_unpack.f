-f rtl/common.f
-f rtl/macros.f
rtl/tl_pkg.sv
rtl/tl_flit_pack_wide_fifo.sv
rtl/tl_flit_unpack.sv
dv/unit/unpack/tb_flit_unpack.sv
