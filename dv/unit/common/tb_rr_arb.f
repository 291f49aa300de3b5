-f rtl/common.f
-f rtl/macros.f
dv/unit/common/arb_harness.sv
dv/unit/common/tb_rr_arb.sv
