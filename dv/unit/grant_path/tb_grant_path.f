-f rtl/macros.f
-f rtl/tl_top.f
dv/unit/grant_path/grant_path_units.sv
dv/unit/grant_path/tb_grant_path.sv
