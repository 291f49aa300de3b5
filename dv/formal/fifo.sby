# FIFO, RAM FIFO and spill register order, unbounded. Run from the repository root.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -f rtl/common.f dv/formal/fifo_props.sv --top fifo_props
prep -top fifo_props

[files]
rtl rtl
dv/formal/fifo_props.sv dv/formal/fifo_props.sv
