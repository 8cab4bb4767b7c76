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

# synthesis script and its per-unit report
SYN_THREADS ?= 3
SYN_RUN = $(SYN) $(ROOT)/tools/syn/synth.tcl threads $(SYN_THREADS)
# clock that synthesis builds nd_top for, in ps, inside the 3125 ps that timing is reported at
SYN_TARGET = period 2700
SYN_UNITS = python3 $(ROOT)/tools/syn/unit_report.py
# one MAC lane alone, a flat netlist for the self-test's stuck-at coverage
SYN_LANE_RUN = $(SYN_RUN) top nd_mac_lane

# netlist simulation with the kit's cell models
NETLIST_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
NETLIST_SIM_FLAGS = -nospecify

# layout: the stock flow runs the router's executable in place of its own, and a hook
# after the netlist is read has the virtual clock of the port delays follow the tree
PNR_FLOW = OPENROAD_EXE=$(shell command -v $(PNR)) POST_SYNTH_TCL=$(ROOT)/tools/pnr/follow_tree.tcl

# equivalence of a routed netlist with the RTL of its unit
PNR_EQV = bash $(ROOT)/tools/eqv/layout_eqcheck.sh

# port times of the layout units in the netlist of make pnr-budget, and their budgets
PNR_TIMES = $(PNR) -exit -no_splash $(ROOT)/tools/pnr/border_times.tcl
PNR_BUDGET = python3 $(ROOT)/tools/syn/border_budget.py
