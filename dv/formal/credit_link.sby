# Credit conservation end to end, from the packer through the peer's unpacker into the peer's
# buffers, across link downs that leave entries held there. Bounded at 16 cycles, which
# credit_link_cover.sby shows is deep enough to fill every buffer again after such a link down.
# Run from the repository root.

[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang -DFORMAL -f rtl/macros.f -f rtl/tl_flit_pack.f rtl/tl_flit_unpack.sv dv/formal/credit_link_props.sv --top credit_link_props
prep -top credit_link_props
flatten
memory_map
setundef -init -zero
opt -full
opt_clean
# The AIGER flow takes no undefined bits, and a part-select with a variable index maps to
# gates that give them out of range, so we map here and leave those bits free.
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl rtl
dv/formal/credit_link_props.sv dv/formal/credit_link_props.sv
