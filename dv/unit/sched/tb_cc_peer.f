-f rtl/macros.f
-f rtl/tl_cc.f
dv/unit/sched/tb_cc_peer.sv
