-f rtl/common.f
rtl/tl_pkg.sv
rtl/tl_retry_tx.sv
rtl/tl_retry_rx.sv
rtl/tl_retry.sv
