-f rtl/tl_csr.f
dv/unit/target/tb_csr.sv
