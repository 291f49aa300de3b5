# Tag ownership and per-ID release order of the tracker's tag pool, unbounded. Run from the
# repository root.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -f rtl/common.f dv/formal/chain_props.sv rtl/tl_tracker_chain.sv --top chain_props
prep -top chain_props

[files]
rtl rtl
dv/formal/chain_props.sv dv/formal/chain_props.sv
