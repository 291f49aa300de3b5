-f rtl/common.f
rtl/tl_pkg.sv
rtl/tl_ingress_pkg.sv
rtl/tl_ingress_split.sv
rtl/tl_ingress_wdata.sv
rtl/tl_ingress_rsp.sv
rtl/tl_ingress.sv
