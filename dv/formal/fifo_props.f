+define+TL_PROPS_HARNESS=fifo_props
-f rtl/common.f
-f rtl/macros.f
dv/formal/fifo_props.sv
dv/formal/tb_props.sv
