# Credit conservation at the packer, unbounded by k-induction with the harness's counter
# lemmas. Run from the repository root.

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -f rtl/macros.f -f rtl/tl_flit_pack.f dv/formal/credit_props.sv --top credit_props
prep -top credit_props
flatten
memory_map
setundef -init -zero

[files]
rtl rtl
dv/formal/credit_props.sv dv/formal/credit_props.sv
