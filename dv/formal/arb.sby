# Round-robin arbiter fairness, unbounded. Run from the repository root.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -f rtl/common.f dv/formal/arb_props.sv --top arb_props
prep -top arb_props

[files]
rtl rtl
dv/formal/arb_props.sv dv/formal/arb_props.sv
