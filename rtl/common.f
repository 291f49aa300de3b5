+incdir+rtl/common
rtl/common/tl_crc_pkg.sv
rtl/common/tl_crc32.sv
rtl/common/tl_fifo.sv
rtl/common/tl_fifo_ram.sv
rtl/common/tl_spill.sv
rtl/common/tl_rr_arb.sv
rtl/common/tl_ram_1r1w.sv
rtl/common/tl_ram_1rw.sv
rtl/common/tl_ring.sv
