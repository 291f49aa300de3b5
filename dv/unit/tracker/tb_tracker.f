-f rtl/macros.f
-f rtl/tl_tracker.f
rtl/tl_fit_check.sv
dv/unit/tracker/tb_tracker.sv
