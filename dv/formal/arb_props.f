+define+TL_PROPS_HARNESS=arb_props
-f rtl/common.f
-f rtl/macros.f
dv/formal/arb_props.sv
dv/formal/tb_props.sv
