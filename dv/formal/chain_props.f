+define+TL_PROPS_HARNESS=chain_props
-f rtl/common.f
rtl/tl_tracker_chain.sv
dv/formal/chain_props.sv
dv/formal/tb_props.sv
