-f rtl/common.f
-f rtl/macros.f
rtl/tl_pkg.sv
rtl/tl_retry_tx.sv
rtl/tl_retry_rx.sv
rtl/tl_retry.sv
dv/unit/retry/tb_retry.sv
