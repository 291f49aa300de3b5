# Go-back-N delivery between two retry units over a lossy channel, at a 3-bit sequence, a
# replay buffer of 4 flits and one beat per flit. Bounded at 28 cycles, which retry_cover.sby
# shows is deep enough for a NAK during a replay and for a sequence wrap after a loss whose
# replay has gone out. The replay RAM and other arrays without reset start at zero here, which
# lets synthesis fold away the constant payload bits. Run from the repository root.

[options]
mode bmc
depth 28

[engines]
abc bmc3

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
