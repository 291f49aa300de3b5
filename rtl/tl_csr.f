-f rtl/common.f
rtl/tl_pkg.sv
rtl/tl_csr_status.sv
rtl/tl_csr.sv
