-f rtl/macros.f
-f rtl/tl_tracker.f
dv/unit/tracker/tb_tracker.sv
