-f rtl/macros.f
-f rtl/tl_tracker.f
dv/unit/grant_stage/tb_grant_stage.sv
