-f rtl/macros.f
-f rtl/tl_target.f
dv/unit/target/tb_target.sv
