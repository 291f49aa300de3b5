+define+TL_PROPS_HARNESS=credit_link_props
-f rtl/macros.f
-f rtl/tl_flit_pack.f
rtl/tl_flit_unpack.sv
dv/formal/credit_link_props.sv
dv/formal/tb_props.sv
