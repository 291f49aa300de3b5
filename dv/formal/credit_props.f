+define+TL_PROPS_HARNESS=credit_props
-f rtl/macros.f
-f rtl/tl_flit_pack.f
dv/formal/credit_props.sv
dv/formal/tb_props.sv
