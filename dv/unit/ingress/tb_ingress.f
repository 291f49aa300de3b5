-f rtl/tl_ingress.f
-f rtl/macros.f
dv/unit/ingress/tb_ingress.sv
