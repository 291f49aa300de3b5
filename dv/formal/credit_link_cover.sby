# Reachability for credit_link.sby within its 16 cycles: every peer buffer full, and full again
# after a link down that left entries held in it. Run from the repository root.

[options]
mode cover
depth 16

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -f rtl/macros.f -f rtl/tl_flit_pack.f rtl/tl_flit_unpack.sv dv/formal/credit_link_props.sv --top credit_link_props
prep -top credit_link_props
flatten
memory_map
setundef -init -zero
opt -full
opt_clean

[files]
rtl rtl
dv/formal/credit_link_props.sv dv/formal/credit_link_props.sv
