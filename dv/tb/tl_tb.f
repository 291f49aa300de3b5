-f rtl/tl_top.f
-f rtl/macros.f
+incdir+dv/tb
dv/tb/tl_tb_pkg.sv
dv/tb/tl_tb_service_pkg.sv
dv/tb/tl_tb_peer_pkg.sv
dv/tb/tl_lane_switch.sv
dv/tb/tl_lane_pipe.sv
dv/tb/tl_lane_model.sv
dv/tb/tl_flit_monitor.sv
dv/tb/tl_axi_master_bfm.sv
dv/tb/tl_axi_mem_model.sv
dv/tb/tl_apb_bfm.sv
dv/tb/tl_tb_top.sv
