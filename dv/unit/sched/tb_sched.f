-f rtl/tl_sched.f
rtl/tl_watchdog.sv
dv/unit/sched/tb_sched.sv
