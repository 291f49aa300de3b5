# Flip-flops outside the SRAM macros, from a generic synthesis of the whole design. The
# macros are read as black boxes, so their simulation models never turn into flip-flops.

read_slang -DSYNTHESIS --blackboxed-module fakeram7_128x64 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_64x28 --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_32x46 --blackboxed-module fakeregfile_64x64 -f rtl/macros.f -f rtl/tl_top.f --top tl_top
hierarchy -check -top tl_top
synth -top tl_top -flatten -noabc
