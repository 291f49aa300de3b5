-f rtl/common.f
-f rtl/macros.f
dv/unit/common/fifo_harness.sv
dv/unit/common/tb_fifo.sv
