-f rtl/common.f
-f rtl/macros.f
dv/unit/common/ram_harness.sv
dv/unit/common/tb_ram.sv
