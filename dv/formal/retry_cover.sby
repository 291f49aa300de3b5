# Reachability for retry.sby within its 28 cycles: a NAK during a replay and a delivery after
# it, recovery after a loss, and a sequence wrap with and without a loss before it. The
# replay RAM and other arrays without reset start at zero here, as in retry.sby. Run from the
# repository root.

[options]
mode cover
depth 28

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -f rtl/macros.f -f rtl/tl_retry.f dv/formal/retry_props.sv --top retry_props
prep -top retry_props
flatten
memory_map
setundef -init -zero
opt -full
opt_clean

[files]
rtl rtl
dv/formal/retry_props.sv dv/formal/retry_props.sv
