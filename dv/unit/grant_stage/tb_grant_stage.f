-f rtl/macros.f
-f rtl/tl_tracker.f
rtl/tl_sched_pkg.sv
rtl/tl_sched_rates.sv
rtl/tl_sched_heads.sv
rtl/tl_sched_defer.sv
rtl/tl_sched_drr.sv
rtl/tl_sched_grant.sv
rtl/tl_sched.sv
dv/unit/grant_stage/tb_grant_stage.sv
