# M06 changes a zero-extending cast of fill_q to a narrower cast that still holds every bit of
# fill_q (FillWidth < LevelWidth), so the mutant is equivalent. Run from build/mutants after
# dv/mutants/run.py has made the baseline and M06 trees.

[gold]
read_slang -DSYNTHESIS -I baseline/rtl/common baseline/rtl/tl_pkg.sv baseline/rtl/tl_sched_rates.sv --top tl_sched_rates
prep -top tl_sched_rates

[gate]
read_slang -DSYNTHESIS -I M06/rtl/common M06/rtl/tl_pkg.sv M06/rtl/tl_sched_rates.sv --top tl_sched_rates
prep -top tl_sched_rates

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
