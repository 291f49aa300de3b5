+define+TL_PROPS_HARNESS=retry_props_full
-f rtl/macros.f
-f rtl/tl_retry.f
dv/formal/retry_props.sv
dv/formal/retry_props_full.sv
dv/formal/tb_props.sv
