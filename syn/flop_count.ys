# Flip-flops outside the SRAM macros, from a generic synthesis of the whole design

read_slang -DSYNTHESIS -f rtl/macros.f -f rtl/tl_top.f --top tl_top
blackbox fakeram7_* fakeregfile_*
hierarchy -check -top tl_top
synth -top tl_top -flatten -noabc
stat
