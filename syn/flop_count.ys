# Flip-flops outside the SRAM macros, from a generic synthesis of the whole design. The Makefile
# reads the design with the macros as black boxes and marks each unit to keep its own boundary,
# so the statistics below list every unit instance with its own count.

hierarchy -check -top tl_top
# The check passes took over a third of the run time. The last one, at the end of synth, only
# reports, so it is left out
synth -top tl_top -flatten -noabc -run begin:check
stat
