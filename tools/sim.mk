# Simulator commands for the test runner (dv/run_tests.py fills the fields in braces)

DV_SIM_RUN ?= poppy sim -f {flist} --top {top} --seed {seed} {plusargs}
DV_SIM_RANDOM_INIT ?= --two-state=random:{seed} --two-state-module {dut}
