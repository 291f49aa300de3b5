# Flip-flops outside the SRAM macros, from a generic synthesis of the whole design
# The macros are black boxes at read time, because the reader flattens the design.

read_slang -DSYNTHESIS -f rtl/macros.f -f rtl/tl_top.f --top tl_top --blackboxed-module fakeram7_128x64 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_64x28 --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_32x46 --blackboxed-module fakeregfile_64x64
hierarchy -check -top tl_top
proc
flatten
opt_clean
opt -fast
memory
opt_clean
techmap t:$*dff* t:$*dlatch*
stat
