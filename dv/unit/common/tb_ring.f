-f rtl/common.f
-f rtl/macros.f
dv/unit/common/ring_harness.sv
dv/unit/common/tb_ring.sv
