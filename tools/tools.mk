SIM ?= poppy
SYN ?= gatesyn
PNR ?= laypnr
EQV ?= eqcheck

# simulation: compile and run in one call, exit 1 on $error or a failed assertion
SIM_RUN = $(SIM) sim
SIM_SEED = --seed
SIM_TOP = --top
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module $(2)
SIM_DEFINE = +define+

# elaboration check: no latch, loop, undriven or multiply driven net
ELAB_RUN = $(SYN) lint --rules chip --no-latches --blackbox nd_clock_gate
ELAB_TOP = --top

# synthesis
SYN_VERSION = $(SYN) --version
