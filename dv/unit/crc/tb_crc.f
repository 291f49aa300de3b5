-f rtl/common.f
dv/unit/crc/tb_crc.sv
