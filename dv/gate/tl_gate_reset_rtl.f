-f rtl/tl_top.f
-f rtl/macros.f
dv/gate/tl_gate_reset_tb.sv
