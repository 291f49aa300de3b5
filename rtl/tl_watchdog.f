-f rtl/common.f
rtl/tl_pkg.sv
rtl/tl_watchdog.sv
