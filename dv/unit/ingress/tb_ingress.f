-f rtl/tl_ingress.f
dv/unit/ingress/tb_ingress.sv
