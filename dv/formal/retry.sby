# Go-back-N delivery between two retry units over a lossy channel. The units have no size
# parameters, so this is a bounded proof of 48 cycles, enough for a lost flit, its replay and
# the two flits behind it (retry_cover.sby shows that recovery is reachable). The replay RAM
# and other arrays without reset start at zero here, which lets synthesis fold away the
# constant payload bits. The run stops after ten minutes and then counts as undecided. Run
# from the repository root.

[options]
mode bmc
depth 48
timeout 600

[engines]
smtbmc bitwuzla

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
