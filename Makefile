ROOT := $(abspath .)
BUILD := $(ROOT)/build
SEED ?= 1

include tools/tools.mk

TOP_F := rtl/nd_top.f
PROOF_DEFINE := ND_PROOF
VLT_WAIVERS := rtl/lint_waivers.vlt

UNIT_DIRS := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/tb.f))))
UNIT_TESTS := $(UNIT_DIRS) $(patsubst tb_%.f,%,$(notdir $(wildcard dv/unit/*/tb_*.f)))

.PHONY: tools-check all ci lint lint-verilator lint-slang lint-verilator-shipped lint-verilator-proof \
  lint-slang-shipped lint-slang-proof lint-format elab test unit unit-fetch-seeds model-test top-tests top-random random-sweep verilator-tests \
  verilator-build kernels vkernels mutants mutants-ci clean model-build
all: lint elab test

# CI: the six targets. Make starts prerequisites in the order given, so the
# Verilator build, the proofs and the longest single runs come first and
# overlap the build, and the many short runs fill the cores after them.
CI_FIRST := verilator-build formal faults-ci debug-steps vote-kernel-flip vote-random known-rtl \
  kernel-fir vkernel-fir vkernel-fft256 mutants

ci: $(CI_FIRST) coverage test lint elab

# TOOLS
# A missing tool fails the run here rather than as a skipped step later.
tools-check:
	for tool in verilator verilator_coverage slang verible-verilog-format sby eqy yosys $(SIM) $(SYN); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# LINT
lint: lint-verilator lint-slang lint-format

# Every SystemVerilog file of the tree must be as the formatter writes it.
lint-format:
	verible-verilog-format --verify --inplace $$(git ls-files '*.sv' '*.svh')

# the shipped and the proof build side by side
lint-verilator: lint-verilator-shipped lint-verilator-proof
lint-slang: lint-slang-shipped lint-slang-proof

lint-verilator-shipped:
	verilator --lint-only -Wall $(VLT_WAIVERS) -F $(TOP_F) --top-module nd_top

lint-verilator-proof:
	verilator --lint-only -Wall $(VLT_WAIVERS) +define+$(PROOF_DEFINE) -F $(TOP_F) --top-module nd_top

lint-slang-shipped:
	slang --quiet -F $(TOP_F) --top nd_top

lint-slang-proof:
	slang --quiet -D$(PROOF_DEFINE) -F $(TOP_F) --top nd_top

# ELABORATION
elab:
	mkdir -p $(BUILD)/elab
	$(ELAB_RUN) $(ELAB_TOP) nd_top -F $(TOP_F)
	$(ELAB_RUN) $(ELAB_TOP) nd_top -D $(PROOF_DEFINE) -F $(TOP_F)

# TESTS
# The voting targets measure the recovery cost and run the random
# programs with one injection each (see VOTING RECOVERY COST below).
test: top-tests unit model-test agu-rtl known-rtl vote-delay vote-delay-stuck vote-random vote-marked \
  vote-kernel-flip debug-steps faults-ci formal-miter-sim

# Every user of the model's programs waits for one build of them.
model-build:
	$(MAKE) -C dv/model all BUILD=$(BUILD)/model

model-test: model-build
	$(MAKE) -C dv/model test BUILD=$(BUILD)/model

unit: $(addprefix unit-,$(UNIT_TESTS)) unit-fetch-seeds

# The fetch testbench draws its programs, stalls and bit errors from the seed,
# so CI runs it on a range of seeds, each in its own folder.
FETCH_SEEDS := $(shell seq 1 20)

unit-fetch-seeds: $(addprefix unit-fetch-seed-,$(FETCH_SEEDS))

unit-fetch-seed-%:
	mkdir -p $(BUILD)/unit/fetch-seed$*
	cd $(BUILD)/unit/fetch-seed$* && $(SIM_RUN) -F $(ROOT)/dv/unit/fetch/tb.f $(SIM_TOP) tb_fetch $(SIM_SEED) $*

unit-%:
	mkdir -p $(BUILD)/unit/$*
	dir=$(firstword $(subst _, ,$*)); \
	list=dv/unit/$$dir/tb.f; [ "$$dir" = "$*" ] || list=dv/unit/$$dir/tb_$*.f; \
	if [ -f dv/unit/$$dir/gen.py ]; then python3 dv/unit/$$dir/gen.py $(BUILD)/unit/$*; fi; \
	cd $(BUILD)/unit/$* && $(SIM_RUN) -F $(ROOT)/$$list $(SIM_TOP) tb_$* $(SIM_SEED) $(SEED) +OUTDIR=$(BUILD)/unit/$*

# TOP-LEVEL TESTS
# Directed tests are the programs and settings files of dv/tests/cases, so a
# new .s or .args file joins by itself. Random programs are the lines of
# dv/tests/cases/random_seeds.txt: the words before the first plusarg go to
# randprog.py, @label in a plusarg is replaced by that label's address.
TOP_TESTS := $(sort $(basename $(notdir $(wildcard dv/tests/cases/*.s dv/tests/cases/*.args))))
KERNEL_TESTS := fir fir_short fir_short_mac1 arf arf_alu2 arf_alu3 arf_mac3 fft fft_mac0 fft256 \
  biquad biquad_fma0 biquad_fma2 fmalat arf_ground_run arf_ground_break fir_short_ground_run \
  fft_ground_run fft3
KERNEL_BASE_fir_short_mac1 := fir_short
KERNEL_BASE_arf_alu2 := arf
KERNEL_BASE_arf_alu3 := arf
KERNEL_BASE_arf_mac3 := arf
KERNEL_BASE_fft_mac0 := fft
KERNEL_BASE_biquad_fma0 := biquad
KERNEL_BASE_biquad_fma2 := biquad

# A ground command over APB while a kernel runs may add up to 24 cycles, the
# recovery limit. One given at a breakpoint before the timed part adds none.
KERNEL_BASE_arf_ground_run := arf
KERNEL_BASE_arf_ground_break := arf
KERNEL_BASE_fir_short_ground_run := fir_short
KERNEL_BASE_fft_ground_run := fft
KERNEL_LIMIT_arf_ground_run := 24
KERNEL_LIMIT_fir_short_ground_run := 24
KERNEL_LIMIT_fft_ground_run := 24
KERNEL_ARGS_arf_ground_run := +DBG=kernel_ground_arf_run.dbg
KERNEL_ARGS_arf_ground_break := +DBG=kernel_ground_arf_break.dbg +HOLD_FETCH
KERNEL_ARGS_fir_short_ground_run := +DBG=kernel_ground_fir_run.dbg
KERNEL_ARGS_fft_ground_run := +DBG=kernel_ground_fft_run.dbg
RANDOM_LIST := dv/tests/cases/random_seeds.txt
RANDOM_SEEDS := $(shell awk '$$1 !~ /^\#/ && NF { print $$1 }' $(RANDOM_LIST))

# SIMULATOR SPLIT
# Verilator runs every top-level test, kernel and random program, with the
# bound checkers and coverage built in (see COVERAGE). The project simulator
# runs its share: the names whose CRC-32 is a multiple of SPLIT. A kernel
# variant goes by the name of the kernel it is compared with, so that both
# count cycles on the same simulator. SPLIT=1 gives it every test.
SPLIT ?= 2
kernel_key = $(or $(KERNEL_BASE_$(1)),$(1))
SPLIT_KEYS := $(TOP_TESTS) $(sort $(foreach k,$(KERNEL_TESTS),$(call kernel_key,$(k)))) \
  $(addprefix random_,$(RANDOM_SEEDS))
SIM_KEYS := $(if $(filter 1,$(SPLIT)),$(SPLIT_KEYS),$(shell python3 -c 'import sys, zlib; \
  print(*[name for name in sys.argv[1:] if zlib.crc32(name.encode()) % $(SPLIT) == 0])' $(SPLIT_KEYS)))
VLT_KEYS := $(SPLIT_KEYS)
split_kernels = $(foreach k,$(KERNEL_TESTS),$(if $(filter $(call kernel_key,$(k)),$(1)),$(k)))
split_random = $(patsubst random_%,%,$(filter random_%,$(1)))

top-tests: $(addprefix kernel-,$(call split_kernels,$(SIM_KEYS))) \
  $(addprefix random-,$(call split_random,$(SIM_KEYS))) \
  $(addprefix top-,$(filter $(SIM_KEYS),$(TOP_TESTS)))

verilator-tests: $(addprefix vkernel-,$(call split_kernels,$(VLT_KEYS))) \
  $(addprefix vrandom-,$(call split_random,$(VLT_KEYS))) \
  $(addprefix vtop-,$(filter $(VLT_KEYS),$(TOP_TESTS)))

# every kernel or random program on one simulator
kernels: $(addprefix kernel-,$(KERNEL_TESTS))
vkernels: $(addprefix vkernel-,$(KERNEL_TESTS))
top-random: $(addprefix random-,$(RANDOM_SEEDS))

# seeds FIRST to LAST of SWEEP outside the lists, SWEEP_SIM=v for Verilator
random-sweep:
	mkdir -p $(BUILD) && seq $(SWEEP) | awk '{ print $$0, "$(SWEEP_OPTIONS)" }' > $(BUILD)/sweep_seeds.txt
	$(MAKE) -k $$(seq $(SWEEP) | sed 's/^/$(SWEEP_SIM)random-/') RANDOM_LIST=$(BUILD)/sweep_seeds.txt

top-%:
	bash dv/scripts/known_failure.sh $* bash dv/scripts/run_test.sh -n $(SEED) -o $(BUILD)/top/$* $*

# Verilator runs share one build, made here ahead of them.
verilator-build:
	bash dv/scripts/run_test.sh -b

vtop-%: verilator-build
	bash dv/scripts/known_failure.sh $* bash dv/scripts/run_test.sh -v -n $(SEED) -o $(BUILD)/vtop/$* $*

# $(call random_program,SEED,DIRECTORY,SIMULATOR OPTION)
define random_program
mkdir -p $(2)
rest=$$(awk -v seed=$(1) '$$1 == seed { $$1 = ""; print; found = 1 } END { exit !found }' \
  $(RANDOM_LIST)) || { echo "random_$(1): no line in $(RANDOM_LIST)"; exit 1; }; \
name=random_$(1); base=$(2)/$$name; gen=""; plus=""; \
for word in $$rest; do case $$word in +*) plus="$$plus $$word";; *) gen="$$gen $$word";; esac; done; \
python3 dv/scripts/randprog.py --seed $(1) $$gen -o $$base.s && \
python3 dv/scripts/ndasm.py $$base.s -o $$base.img -m $$base.map || exit 1; \
for label in $$(echo "$$plus" | grep -o '@[A-Za-z_][A-Za-z0-9_]*' | sort -u); do \
  address=$$(awk -v name=$${label#@} '$$1 == name { print $$2 }' $$base.map); \
  [ -n "$$address" ] || { echo "$$name: no label $$label"; exit 1; }; \
  plus=$$(echo "$$plus" | sed "s/$$label/$$address/g"); \
done; \
bash dv/scripts/known_failure.sh $$name bash dv/scripts/run_test.sh $(3) -n $(SEED) -o $$base -i $$base.img $$name $$plus
endef

random-%:
	$(call random_program,$*,$(BUILD)/random,)

vrandom-%: verilator-build
	$(call random_program,$*,$(BUILD)/vrandom,-v)

# $(call kernel_run,NAME,DIRECTORY,SIMULATOR OPTION)
define kernel_run
mkdir -p $(2)
python3 dv/scripts/kernels.py image $(1) $(2)
bash dv/scripts/run_test.sh $(3) -n $(SEED) -i $(2)/$(1).img -o $(2)/$(1).run $(1) \
  +DUMP=$(2)/$(1).dump +TIMEOUT=400000 $(KERNEL_ARGS_$(1))
python3 dv/scripts/kernels.py check $(1) $(2)/$(1).dump --timed \
  $(if $(KERNEL_BASE_$(1)),$(if $(KERNEL_LIMIT_$(1)),--extra-cycles \
  $(2)/$(KERNEL_BASE_$(1)).dump $(KERNEL_LIMIT_$(1)),--same-cycles $(2)/$(KERNEL_BASE_$(1)).dump))
endef

.SECONDEXPANSION:
kernel-%: $$(if $$(KERNEL_BASE_$$*),kernel-$$(KERNEL_BASE_$$*))
	$(call kernel_run,$*,$(BUILD)/kernels,)

vkernel-%: verilator-build $$(if $$(KERNEL_BASE_$$*),vkernel-$$(KERNEL_BASE_$$*))
	$(call kernel_run,$*,$(BUILD)/vkernels,-v)

# COVERAGE
# Lines and branches of the shipped RTL and the cover points of the test
# plan, merged over every Verilator run. Checker, bind and cover modules are
# not counted. Excluded lines and unreached bins are listed with their
# reasons in dv/coverage_exclusions.txt. A missing data file fails the run,
# unless its test is listed in dv/tests/cases/known_failures.txt, whose
# failure may stop it before the data are written. Such a run is printed as
# not counted.
.PHONY: coverage
COVERAGE_UNITS := fma
COVERAGE_DATA := $(foreach t,$(TOP_TESTS),$(BUILD)/vtop/$(t)/coverage.dat) \
  $(foreach k,$(KERNEL_TESTS),$(BUILD)/vkernels/$(k).run/coverage.dat) \
  $(foreach s,$(RANDOM_SEEDS),$(BUILD)/vrandom/random_$(s)/coverage.dat) \
  $(foreach u,$(COVERAGE_UNITS),$(BUILD)/vunit/$(u)/coverage.dat)
VUNIT_COVER_fma := dv/tb/tb_cover_fma.sv dv/tb/tb_cover_fma_bind.sv

coverage: verilator-tests $(addprefix vunit-,$(COVERAGE_UNITS))
	python3 dv/scripts/cover_merge.py --exclusions dv/coverage_exclusions.txt --out $(BUILD)/coverage \
	  --known-failures dv/tests/cases/known_failures.txt $(COVERAGE_DATA)

# A unit testbench under Verilator, with its checkers and cover points.
vunit-%:
	mkdir -p $(BUILD)/vunit/$*
	dir=$(firstword $(subst _, ,$*)); \
	list=dv/unit/$$dir/tb.f; [ "$$dir" = "$*" ] || list=dv/unit/$$dir/tb_$*.f; \
	if [ -f dv/unit/$$dir/gen.py ]; then python3 dv/unit/$$dir/gen.py $(BUILD)/vunit/$*; fi; \
	verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style --assert -O2 \
	  --coverage-line --coverage-user --x-assign unique --x-initial unique \
	  -F $$list $(VUNIT_COVER_$*) --top-module tb_$* -Mdir $(BUILD)/vunit/$*/obj -j "$$(nproc)" \
	  > $(BUILD)/vunit/$*/build.log 2>&1 || { tail -20 $(BUILD)/vunit/$*/build.log; exit 1; }; \
	cd $(BUILD)/vunit/$* && rm -f coverage.dat && { ./obj/Vtb_$* +verilator+seed+$(SEED) \
	  +verilator+rand+reset+2 +verilator+error+limit+1000 +OUTDIR=$(BUILD)/vunit/$* > sim.log 2>&1; \
	  status=$$?; tail -5 sim.log; ! grep -E "^(\[[0-9]+\] )?%(Error|Fatal)" sim.log && [ $$status = 0 ]; }

SYN_DIR := $(BUILD)/syn
SYN_UNITS_KEPT := nd_fetch nd_core nd_aslot nd_commit nd_mem nd_axi_slv nd_axi_mst
SYN_UNIT_CELLS := fetch=u_fetch/* aslot=u_core/g_aslot* commit=u_core/u_commit/* core=u_core/* \
  mem=u_mem/* bus=u_axi_*
MEM_F := rtl/pkg.f rtl/lib.f rtl/mpu.f rtl/lsu.f

.PHONY: synth synth-mem synth-fma synth-debug netlist-mem agu-rtl netlist-top known-rtl

# SYNTHESIS
synth:
	mkdir -p $(SYN_DIR)/top
	cd $(SYN_DIR)/top && $(SYN_RUN) top nd_top out $(SYN_DIR)/top sdc $(ROOT)/syn/nd_top.sdc \
	  list $(ROOT)/$(TOP_F) define ND_RAM_MACRO $(foreach m,$(SYN_UNITS_KEPT),keep $(m)) \
	  $(SYN_TARGET) $(foreach u,$(SYN_UNIT_CELLS),unit '$(u)') reset rst_ni > synth.log 2>&1 || { tail -20 synth.log; exit 1; }
	python3 syn/check_generators.py $(SYN_DIR)/top/nd_top.v
	$(SYN_UNITS) nd_top $(SYN_DIR)/top > $(SYN_DIR)/top/units.txt
	cat $(SYN_DIR)/top/results.txt $(SYN_DIR)/top/units.txt

synth-mem:
	mkdir -p $(SYN_DIR)/mem
	cd $(SYN_DIR)/mem && $(SYN_RUN) top nd_mem out $(SYN_DIR)/mem sdc $(ROOT)/syn/nd_mem.sdc \
	  $(foreach f,$(MEM_F),list $(ROOT)/$(f)) define ND_RAM_MACRO \
	  > synth.log 2>&1 || { tail -20 synth.log; exit 1; }
	python3 syn/check_generators.py $(SYN_DIR)/mem/nd_mem.v

synth-fma:
	mkdir -p $(SYN_DIR)/fma
	cd $(SYN_DIR)/fma && $(SYN_RUN) top nd_fma out $(SYN_DIR)/fma sdc $(ROOT)/syn/nd_fma.sdc \
	  list $(ROOT)/rtl/pkg.f list $(ROOT)/rtl/aslot.f > synth.log 2>&1 || { tail -20 synth.log; exit 1; }
	cat $(SYN_DIR)/fma/results.txt

# The debug unit on its own, with the top-level port delays on every port.
synth-debug:
	mkdir -p $(SYN_DIR)/debug
	cd $(SYN_DIR)/debug && $(SYN_RUN) top nd_debug out $(SYN_DIR)/debug sdc $(ROOT)/syn/nd_top.sdc \
	  list $(ROOT)/rtl/pkg.f list $(ROOT)/rtl/issue.f list $(ROOT)/rtl/debug.f \
	  > synth.log 2>&1 || { tail -20 synth.log; exit 1; }
	cat $(SYN_DIR)/debug/results.txt

# NETLIST SIMULATION
netlist-mem: synth-mem
	test -n "$(NETLIST_CELLS)"
	mkdir -p $(SYN_DIR)/netlist-mem
	cd $(SYN_DIR)/netlist-mem && $(SIM_RUN) $(NETLIST_SIM_FLAGS) $(NETLIST_CELLS) \
	  $(SYN_DIR)/mem/nd_mem.v $(SIM_DEFINE)ND_NETLIST -F $(ROOT)/dv/netlist/tb_mem_netlist.f \
	  $(SIM_TOP) tb_mem_netlist $(SIM_SEED) $(SEED)

agu-rtl:
	mkdir -p $(SYN_DIR)/agu-rtl
	cd $(SYN_DIR)/agu-rtl && $(SIM_RUN) -F $(ROOT)/dv/netlist/tb_mem_rtl.f \
	  $(SIM_TOP) tb_mem_netlist $(SIM_SEED) $(SEED)

# Each run first idles from X with every output checked, then loads one kernel through
# the AXI slave, runs it to its halt and checks its DTCM results and cycle count.
NETLIST_KERNEL := fir_short
NETLIST_MODEL := $(wildcard $(ROOT)/dv/model/nd_*.c)
NETLIST_KERNEL_ARGS := +IMAGE=$(NETLIST_KERNEL).img +DUMP=$(NETLIST_KERNEL).dump +DUMP_BYTES=5000

# $(call netlist_run,DIRECTORY,SIMULATOR SOURCES)
define netlist_run
mkdir -p $(1)
cd $(1) && $(SIM_RUN) $(2) $(NETLIST_MODEL) $(SIM_TOP) tb_top_netlist $(SIM_SEED) $(SEED)
python3 dv/scripts/kernels.py image $(NETLIST_KERNEL) $(1)
cd $(1) && $(SIM_RUN) $(2) $(NETLIST_MODEL) $(SIM_TOP) tb_top_netlist $(SIM_SEED) $(SEED) $(NETLIST_KERNEL_ARGS)
endef

netlist-top: synth known-rtl
	test -n "$(NETLIST_CELLS)"
	$(call netlist_run,$(SYN_DIR)/netlist-top,$(NETLIST_SIM_FLAGS) $(NETLIST_CELLS) $(SYN_DIR)/top/nd_top.v \
	  -F $(ROOT)/dv/netlist/tb_top_netlist.f)
	python3 dv/scripts/kernels.py check $(NETLIST_KERNEL) $(SYN_DIR)/netlist-top/$(NETLIST_KERNEL).dump \
	  --same-cycles $(SYN_DIR)/known-rtl/$(NETLIST_KERNEL).dump

known-rtl:
	$(call netlist_run,$(SYN_DIR)/known-rtl,-F $(ROOT)/dv/netlist/tb_top_rtl.f)
	python3 dv/scripts/kernels.py check $(NETLIST_KERNEL) $(SYN_DIR)/known-rtl/$(NETLIST_KERNEL).dump

# LAYOUT
# Each unit is synthesized alone with the layout SDC and taken through the stock
# flow from its netlist. The flow would synthesize again unless its own netlist and
# SDC are named as up to date (-o).
PNR_DIR := $(BUILD)/pnr
PNR_CORES ?= 3
# layout units, smallest first, and their instances in nd_top
PNR_BORDERS := axi_mst=u_axi_mst irq=u_core/u_irq mpu=u_core/u_mpu debug=u_debug \
  fdc=u_core/u_commit/g_fdc?0?.u_fdc unchecked=u_core/u_commit/u_unchecked except=u_core/u_commit/u_except \
  trf=u_core/u_commit/u_trf csr=u_core/u_commit/u_csr axi_slv=u_axi_slv ptrfile=u_mem/u_ptrfile \
  stbuf=u_mem/u_stbuf lsu=u_mem/g_lslot?0?.u_lsu aslot=u_core/g_aslot?0?.u_aslot dtcm=u_mem/u_dtcm \
  vote=u_core/u_commit/u_vote dbg_state=u_core/u_dbg_state dup_fwd=u_core/u_dup_fwd \
  scoreboard=u_core/u_scoreboard replay=u_core/u_replay bslot=u_core/u_bslot issue=u_core/u_issue \
  operands=u_core/u_operands fetch=u_fetch
# Units whose ports need a longer edge than their cells give at 45% are laid out at
# the utilization that leaves room for every port bit on one track of M4 or M5.
PNR_UTIL_fdc := 30
PNR_UTIL_except := 30
PNR_UTIL_issue := 35
PNR_UTIL_lsu := 40
PNR_UTIL_operands := 40
PNR_UTIL_bslot := 8
PNR_UTIL_scoreboard := 6
PNR_UTIL_dup_fwd := 6
# nd_operands is past 40,000 cells and is laid out with 8 of its 64 registers, which
# narrows its register addresses
PNR_DEFINES_operands := ND_LAYOUT_REGS
PNR_NARROWED_operands := reg_wr_addr_i dbg_reg_addr_i
# the accumulator addresses are the low bits of the register addresses' fields
PNR_TWINS_operands := acc_wr_addr_i=reg_wr_addr_i dbg_acc_addr_i=dbg_reg_addr_i
# Setup is repaired to 40 ps in nd_operands, to leave room for the hold buffers of
# the paths that cross it from port to port.
PNR_SETTINGS_operands := SETUP_SLACK_MARGIN=40
PNR_BUDGETED := $(foreach b,$(PNR_BORDERS),$(firstword $(subst =, ,$(b))))
# The other instances of a repeated unit are timed in nd_top as well, and every port
# bit of the unit takes the latest share over its instances. g_aslot[3] has no FMA and
# is not the build that is laid out.
PNR_REPEATS := fdc.1=u_core/u_commit/g_fdc?1?.u_fdc fdc.2=u_core/u_commit/g_fdc?2?.u_fdc \
  fdc.3=u_core/u_commit/g_fdc?3?.u_fdc lsu.1=u_mem/g_lslot?1?.u_lsu lsu.2=u_mem/g_lslot?2?.u_lsu \
  aslot.1=u_core/g_aslot?1?.u_aslot aslot.2=u_core/g_aslot?2?.u_aslot
PNR_INSTANCES := $(PNR_BORDERS) $(PNR_REPEATS)
PNR_TIMED := $(foreach b,$(PNR_INSTANCES),$(firstword $(subst =, ,$(b))))
PNR_KEPT := $(SYN_UNITS_KEPT) $(addprefix nd_,$(PNR_BUDGETED))

.PHONY: pnr pnr-budget

# units laid out, and the flow's folders of one
PNR_UNITS := $(PNR_BUDGETED)
pnr_base = $(PNR_DIR)/$(1)/flow/$(2)/asap7/nd_$(1)/base

pnr: $(addprefix pnr-done-,$(PNR_UNITS))

# the routed netlist against the RTL, alone or after its layout
pnr-eqv-%:
	$(PNR_EQV) nd_$* $(call pnr_base,$*,results)/6_final.v $(PNR_DIR)/$*/syn/stages $(PNR_DIR)/$*/eqv \
	  $(ROOT)/$(TOP_F) $(PNR_DEFINES_$*)

# a static pattern, so that make does not take pnr-eqv-% for these names
$(addprefix pnr-done-,$(PNR_UNITS)): pnr-done-%: pnr-%
	$(MAKE) --no-print-directory pnr-eqv-$*

pnr-syn-%:
	mkdir -p $(PNR_DIR)/$*/syn
	cd $(PNR_DIR)/$*/syn && DESIGN_NAME=nd_$* LAYOUT_DIR=$(ROOT)/pnr LAYOUT_NARROWED='$(PNR_NARROWED_$*)' \
	  LAYOUT_TWINS='$(PNR_TWINS_$*)' $(SYN_RUN) top nd_$* out $(PNR_DIR)/$*/syn \
	  sdc $(ROOT)/pnr/unit.sdc list $(ROOT)/$(TOP_F) define ND_RAM_MACRO $(foreach d,$(PNR_DEFINES_$*),define $(d)) \
	  stages $(PNR_DIR)/$*/syn/stages \
	  > synth.log 2>&1 || { tail -20 synth.log; exit 1; }
	cat $(PNR_DIR)/$*/syn/results.txt

# The flow runs one step at a time in its own make. Under the jobserver of a
# parallel make pnr, the flow's make found no rule for the SDC of the floorplan.
# The flow's make is called through FLOW_MAKE, so make -n prints it and runs nothing.
FLOW_MAKE := $(MAKE)

pnr-%: pnr-syn-%
	rm -rf $(PNR_DIR)/$*/flow
	mkdir -p $(call pnr_base,$*,results)
	cp $(PNR_DIR)/$*/syn/nd_$*.v $(call pnr_base,$*,results)/1_2_yosys.v
	cp pnr/unit.sdc $(call pnr_base,$*,results)/1_2_yosys.sdc
	cd $(PNR_DIR)/$* && MAKEFLAGS= $(FLOW_MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/pnr/config.mk \
	  WORK_HOME=$(PNR_DIR)/$*/flow LAYOUT_UNIT=nd_$* LAYOUT_DIR=$(ROOT)/pnr LAYOUT_NARROWED='$(PNR_NARROWED_$*)' \
	  LAYOUT_TWINS='$(PNR_TWINS_$*)' \
	  LAYOUT_NETLIST=$(PNR_DIR)/$*/syn/nd_$*.v NUM_CORES=$(PNR_CORES) $(PNR_FLOW) \
	  $(if $(PNR_UTIL_$*),CORE_UTILIZATION=$(PNR_UTIL_$*)) $(PNR_SETTINGS_$*) \
	  -o $(call pnr_base,$*,results)/1_2_yosys.v -o $(call pnr_base,$*,results)/1_2_yosys.sdc \
	  finish > flow.log 2>&1 || { tail -30 flow.log; exit 1; }
	python3 pnr/check_layout.py $(call pnr_base,$*,reports)

# The top with the layout units kept, and the time of each of their ports in it. The
# router's timer reads the flat netlist with the net loads of synthesis.
pnr-budget:
	mkdir -p $(PNR_DIR)/budget
	cd $(PNR_DIR)/budget && $(SYN_RUN) top nd_top out $(PNR_DIR)/budget sdc $(ROOT)/syn/nd_top.sdc \
	  list $(ROOT)/$(TOP_F) define ND_RAM_MACRO $(foreach m,$(sort $(PNR_KEPT)),keep $(m)) \
	  $(SYN_TARGET) $(foreach b,$(PNR_INSTANCES),border '$(b)') > synth.log 2>&1 || { tail -20 synth.log; exit 1; }
	cd $(PNR_DIR)/budget && BUDGET_DIR=$(PNR_DIR)/budget BUDGET_TOP=nd_top BUDGET_SDC=$(ROOT)/syn/nd_top.sdc \
	  BUDGET_UNITS=$(subst $(space),$(comma),$(PNR_TIMED)) $(PNR_TIMES) > times.log 2>&1 \
	  || { tail -20 times.log; exit 1; }
	$(PNR_BUDGET) $(PNR_DIR)/budget --tcl $(ROOT)/pnr/budgets.tcl $(PNR_INSTANCES) > $(PNR_DIR)/budget/shares.txt; \
	  status=$$?; cat $(PNR_DIR)/budget/shares.txt; exit $$status

# SELF-TEST
# The boot self-test of sw/ (see Boot self-test). selftest assembles it with its
# reset entry, selftest-gen writes it again with the signatures of the
# reference model, selftest-cycles runs it from reset and gives its length,
# and selftest-coverage grades the operands it drives into lane 0 of A0 on the
# synthesized lane with kyupy. The coverage target runs outside CI.
SELFTEST_DIR := $(BUILD)/sw
LANE_DIR := $(SYN_DIR)/mac_lane
LANE_COVERAGE_DIR := $(BUILD)/selftest-coverage
LANE_LIBS := $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)

.PHONY: selftest selftest-gen selftest-cycles selftest-coverage synth-lane

selftest:
	mkdir -p $(SELFTEST_DIR)
	python3 dv/scripts/ndasm.py sw/boot.s -o $(SELFTEST_DIR)/selftest.img -m $(SELFTEST_DIR)/selftest.map

selftest-gen: model-build
	python3 sw/gen_selftest.py $(BUILD)/model/ndrun --work $(SELFTEST_DIR)/gen

selftest-cycles: selftest
	dv/scripts/run_test.sh -o $(BUILD)/tb/selftest_boot selftest_boot
	grep -E "^mark: bundle" $(BUILD)/tb/selftest_boot/sim.log

synth-lane:
	mkdir -p $(LANE_DIR)
	cd $(LANE_DIR) && $(SYN_LANE_RUN) out $(LANE_DIR) sdc $(ROOT)/syn/nd_mac_lane.sdc \
	  list $(ROOT)/rtl/pkg.f list $(ROOT)/rtl/aslot.f > synth.log 2>&1 || { tail -20 synth.log; exit 1; }
	cat $(LANE_DIR)/results.txt

selftest-coverage: synth-lane
	python3 -c "import kyupy" || { echo "kyupy is not installed (pip install kyupy)"; exit 1; }
	mkdir -p $(LANE_COVERAGE_DIR)
	dv/scripts/run_test.sh -o $(LANE_COVERAGE_DIR) selftest_boot +LANE_TRACE=$(LANE_COVERAGE_DIR)/lane.txt
	python3 dv/scripts/selftest_cov.py $(LANE_DIR)/nd_mac_lane.v $(LANE_COVERAGE_DIR)/lane.txt \
	  $(LANE_LIBS) > $(LANE_COVERAGE_DIR)/coverage.txt; \
	  status=$$?; cat $(LANE_COVERAGE_DIR)/coverage.txt; exit $$status

# FORMAL
# The TCM arbiters with free requesters: the order and wait properties by
# k-induction, and covers that reach the longest waits.
.PHONY: formal formal-full formal-core-full formal-commit formal-tcm formal-retire formal-retire-full formal-retire-cover formal-vote \
  formal-vote-cover formal-reads formal-reads-cover formal-bypass formal-bypass-full formal-bypass-cover \
  formal-testbugs
formal-tcm:
	mkdir -p $(BUILD)/formal
	cd dv/formal && sby -f --prefix $(BUILD)/formal/tcm_arb tcm_arb.sby

# Every proof side by side, and sby fails the target on a failed, undecided
# or timed-out task. Exactly-once retirement and the bypass proof run at the
# depth that fits CI here and at their stated depth in formal-full (test
# plan, Proofs).
formal: formal-tcm formal-retire formal-commit formal-miter formal-bypass

formal-full: formal-tcm formal-core-full formal-commit formal-miter-full formal-bypass-full

# proof build of nd_core with free fetch, load-store, operand and slot answers
formal-retire formal-retire-full formal-retire-cover:
	mkdir -p $(BUILD)/formal
	cd dv/formal/core && sby -f --prefix $(BUILD)/formal/core core.sby $(subst -,_,$(patsubst formal-%,%,$@))

# Tasks of one proof file that run together go to one call, because the
# proof tool keeps one status database a prefix, which calls side by side
# corrupt.
formal-core-full:
	mkdir -p $(BUILD)/formal
	cd dv/formal/core && sby -f -j 2 --prefix $(BUILD)/formal/core core.sby retire_full retire_cover

# commit unit of the proof build with a free bundle at C
formal-vote formal-vote-cover formal-reads formal-reads-cover:
	mkdir -p $(BUILD)/formal
	cd dv/formal/commit && sby -f --prefix $(BUILD)/formal/commit commit.sby \
	  $(subst -,_,$(patsubst formal-%,%,$@))

formal-commit:
	mkdir -p $(BUILD)/formal
	cd dv/formal/commit && sby -f -j 4 --prefix $(BUILD)/formal/commit commit.sby vote vote_cover reads \
	  reads_cover

# the same core with the real operand path and bypass, checked at E1, and
# the operands again once their producer has written at W, in a task of its
# own at a lower depth
formal-bypass formal-bypass-full:
	mkdir -p $(BUILD)/formal
	cd dv/formal/bypass && sby -f -j 2 --prefix $(BUILD)/formal/bypass bypass.sby \
	  $(subst -,_,$(patsubst formal-%,%,$@)) bypass_reg

formal-bypass-cover:
	mkdir -p $(BUILD)/formal
	cd dv/formal/bypass && sby -f --prefix $(BUILD)/formal/bypass bypass.sby bypass_cover

# deliberate test bugs, each in a copy of the tree, each must fail its proof
formal-testbugs:
	python3 dv/scripts/formal_testbugs.py --build $(BUILD)/formal/testbugs

# Fault miter: a fault-free and a faulty proof-build core on one free
# program, their architectural writes compared in order. One task per
# operator class carries the fault, and the tasks run side by side. The gen
# task puts it on an address generator instead, with load-store syllables in
# the program and that generator optionally marked from the start.
# formal-miter runs the narrow program at the CI depth, formal-miter-full
# at the stated depth beside the reach task, and formal-miter-wide the
# whole program table. The store buffer and nd_mem are read with $$onehot and
# $$onehot0 spelled out, which the formal reader lacks. A timed-out task fails
# its target.
MITER_DIR := $(BUILD)/formal/miter
MITER_CLASSES ?= alu shf mac fma gen
MITER_CI_DEPTH ?= 12
MITER_GEN_CI_DEPTH ?= 12
MITER_CI_SKIP ?= 0
MITER_FULL_DEPTH ?= 30
MITER_WIDE_DEPTH ?= 12
MITER_COVER_DEPTH ?= 40
MITER_GEN_COVER_DEPTH ?= 30
MITER_REACH_DEPTH ?= 24
MITER_ENGINE ?= abc bmc3
MITER_WIDE_ENGINE ?= smtbmc yices
MITER_CI_ENGINE ?= smtbmc yices
MITER_TIMEOUT ?= 7200
MITER_JOBS ?= 5
MITER_FULL_TASKS ?= $(addprefix full_,$(MITER_CLASSES)) reach
MITER_ROOT ?= $(ROOT)
MITER_SED := -e 's|@ROOT@|$(MITER_ROOT)|g' -e 's|@BUILD@|$(BUILD)|g' -e 's|@TIMEOUT@|$(MITER_TIMEOUT)|g' \
  -e 's|@CI_DEPTH@|$(MITER_CI_DEPTH)|g' -e 's|@GEN_CI_DEPTH@|$(MITER_GEN_CI_DEPTH)|g' -e 's|@CI_SKIP@|$(MITER_CI_SKIP)|g' -e 's|@CI_ENGINE@|$(MITER_CI_ENGINE)|g' \
  -e 's|@FULL_DEPTH@|$(MITER_FULL_DEPTH)|g' -e 's|@ENGINE@|$(MITER_ENGINE)|g' \
  -e 's|@WIDE_DEPTH@|$(MITER_WIDE_DEPTH)|g' -e 's|@WIDE_ENGINE@|$(MITER_WIDE_ENGINE)|g' \
  -e 's|@COVER_DEPTH@|$(MITER_COVER_DEPTH)|g' -e 's|@GEN_COVER_DEPTH@|$(MITER_GEN_COVER_DEPTH)|g' -e 's|@REACH_DEPTH@|$(MITER_REACH_DEPTH)|g'

.PHONY: formal-miter formal-miter-full formal-miter-wide formal-miter-cover formal-miter-cover-gen
.PHONY: formal-miter-setup formal-miter-sim
formal-miter-setup:
	mkdir -p $(MITER_DIR)
	sed 's/\$$onehot(overlap)/(overlap != '"'"'0 \&\& (overlap \& (overlap - 1'"'"'b1)) == '"'"'0)/' \
	  $(MITER_ROOT)/rtl/lsu/nd_stbuf.sv > $(MITER_DIR)/nd_stbuf.sv
	grep -q 'overlap - 1' $(MITER_DIR)/nd_stbuf.sv
	sed 's/\$$onehot0(ext_e1)/((ext_e1 \& (ext_e1 - 1'"'"'b1)) == '"'"'0)/' \
	  $(MITER_ROOT)/rtl/lsu/nd_mem.sv > $(MITER_DIR)/nd_mem.sv
	grep -q 'ext_e1 - 1' $(MITER_DIR)/nd_mem.sv
	sed $(MITER_SED) $(MITER_ROOT)/dv/formal/miter/miter.sby > $(MITER_DIR)/miter.sby

formal-miter: formal-miter-setup
	cd $(MITER_DIR) && sby -f -j $(MITER_JOBS) miter.sby $(addprefix ci_,$(MITER_CLASSES))

# the proof tasks and the trace that compares a voted bundle, side by side
formal-miter-full: formal-miter-setup
	cd $(MITER_DIR) && sby -f -j $(MITER_JOBS) miter.sby $(MITER_FULL_TASKS)

# load-store and branch-slot syllables and every opcode
formal-miter-wide: formal-miter-setup
	cd $(MITER_DIR) && sby -f -j $(MITER_JOBS) miter.sby $(addprefix wide_,$(MITER_CLASSES))

# each cover on its own, which the solver takes far longer to settle
formal-miter-cover: formal-miter-setup
	cd $(MITER_DIR) && sby -f miter.sby cover

# a generator vote and the commit of the bundle it replays
formal-miter-cover-gen: formal-miter-setup
	cd $(MITER_DIR) && sby -f miter.sby cover_gen

# the same harness under the simulator, the fault forced on a random
# operator or generator and the properties checked by the bound checker.
# MITER_SIM_ARGS can name the site (+FAULT_GEN=k, +MARKED, +FAULT_SLOT=s).
MITER_SIM_ARGS ?=
formal-miter-sim:
	mkdir -p $(BUILD)/formal/miter-sim
	cd $(BUILD)/formal/miter-sim && $(SIM_RUN) $(SIM_DEFINE)ND_PROOF -F $(ROOT)/dv/formal/miter/sim.f \
	  $(SIM_TOP) tb_miter_sim $(SIM_SEED) $(SEED) $(MITER_SIM_ARGS)

# MUTANTS
# Units whose own tests pass take part in CI with their rows of the table.
MUTANT_UNITS := fetch issue aslot commit lsu bus fma irq mpu vote debug
comma := ,
empty :=
space := $(empty) $(empty)

# Every mutant is a copy of the tree, a build and one test, so each is a
# target of its own and they run side by side under make -j.
MUTANT_IDS := $(shell python3 dv/scripts/mutants.py list)
MUTANT_CI_IDS := $(shell python3 dv/scripts/mutants.py list --units $(subst $(space),$(comma),$(MUTANT_UNITS)))

mutants: $(addprefix mutant-,$(MUTANT_IDS))

mutant-%:
	python3 dv/scripts/mutants.py run $*

mutants-ci: $(addprefix mutant-,$(MUTANT_CI_IDS))

clean:
	rm -rf $(BUILD)

# VOTING RECOVERY COST
# vote-delay runs the bundle after a voted one (+MARK_PC) without a fault and
# then with one, two or four mismatching pairs, and fails a delay over 24
# cycles. vote-marked reruns the kernels with each operator they use marked
# alone and requires the fault-free cycle count.
#
# vote-sweep flips every operator result of one loop pass of arf, fir_short,
# fft and biquad, one at a time, and then both generators of every LD and ST
# of one pass of each campaign kernel, fft3 included, in the address and in
# the pointer half. It fails a run over 24 extra cycles and a generator flip
# that is not voted. It runs vote-delay-long first, for the placements that
# the kernels lack. vote-sweep-marked repeats it with the flipped operator or
# generator marked beforehand and requires the fault-free cycle count. Both
# run outside CI, which keeps vote-kernel-flip and vote-marked.
vote-sweep: model-build verilator-build vote-delay-long
	python3 dv/scripts/faults.py --sweep flip --jobs $(JOBS) --sim $(FAULT_SIM) \
	  --build $(BUILD)/vote-sweep

vote-sweep-marked: model-build verilator-build
	python3 dv/scripts/faults.py --sweep marked --jobs $(JOBS) --sim $(FAULT_SIM) \
	  --build $(BUILD)/vote-sweep-marked

VOTE_DELAY_TESTS := vote_multi-one vote_multi-two vote_multi-four vote_multi-orig
# The address generators that fir_short and fft3 use are marked one at a time
# in the same way (vote-marked-gen).
VOTE_MARKED_KERNELS := $(foreach c,0 1 2 3,fir_short_mac$(c) arf_alu$(c) arf_mac$(c) fft_alu$(c) \
  fft_shf$(c) fft_mac$(c))
VOTE_MARKED_GEN_KERNELS := fir_short_agu0 fir_short_chk1 fir_short_agu1 fir_short_chk2 \
  $(foreach l,0 1 2,fft3_agu$(l) fft3_chk$(l))
$(foreach k,$(filter fir_short_%,$(VOTE_MARKED_KERNELS) $(VOTE_MARKED_GEN_KERNELS)),$(eval \
  KERNEL_BASE_$(k) := fir_short))
$(foreach k,$(filter arf_%,$(VOTE_MARKED_KERNELS)),$(eval KERNEL_BASE_$(k) := arf))
$(foreach k,$(filter fft_%,$(VOTE_MARKED_KERNELS)),$(eval KERNEL_BASE_$(k) := fft))
$(foreach k,$(filter fft3_%,$(VOTE_MARKED_GEN_KERNELS)),$(eval KERNEL_BASE_$(k) := fft3))

.PHONY: vote-delay vote-delay-long vote-delay-stuck vote-marked vote-marked-gen vote-random

# Random programs with one flip or stuck-at each, from
# dv/tests/cases/random_vote_seeds.txt
VOTE_RANDOM_LIST := dv/tests/cases/random_vote_seeds.txt

VOTE_RANDOM_SEEDS := $(shell awk '$$1 !~ /^\#/ && NF { print $$1 }' $(VOTE_RANDOM_LIST))

# one target a program, so that they run side by side
vote-random: $(addprefix vote-random-,$(VOTE_RANDOM_SEEDS))

vote-random-%: model-build
	mkdir -p $(BUILD)/random
	line=$$(awk -v seed=$* '$$1 == seed { print; found = 1 } END { exit !found }' $(VOTE_RANDOM_LIST)) \
	  || { echo "random_vote_$*: no line in $(VOTE_RANDOM_LIST)"; exit 1; }; \
	set -- $$line; kind=$$2; shift 2; \
	name=random_vote_$*; base=$(BUILD)/random/$$name; gen=""; plus=""; \
	for word in "$$@"; do case $$word in +*) plus="$$plus $$word";; *) gen="$$gen $$word";; esac; done; \
	python3 dv/scripts/randprog.py --seed $* $$gen -o $$base.s && \
	python3 dv/scripts/ndasm.py $$base.s -o $$base.img -m $$base.map && \
	fault=$$(python3 dv/scripts/randprog.py --seed $* --pick $$kind $$base.img \
	  --ndrun $(BUILD)/model/ndrun) || exit 1; \
	echo "$$name: $$fault"; \
	bash dv/scripts/known_failure.sh $$name bash dv/scripts/run_test.sh -o $$base -i $$base.img $$name $$fault $$plus

# $(call vote_delay,CLEAN TEST,TESTS)
define vote_delay
base=$$(sed -n 's/^mark: bundle [0-9a-f]* committed in cycle \([0-9]*\)$$/\1/p' \
  $(BUILD)/top/$(1)/sim.log); \
test -n "$$base" || { echo "$(1): no fault-free commit cycle"; exit 1; }; \
status=0; \
for test in $(2); do \
  bash dv/scripts/run_test.sh -n $(SEED) -o $(BUILD)/top/$$test-delay $$test +MARK_BASE=$$base \
    || status=1; \
  grep "^mark: [0-9]* cycles" $(BUILD)/top/$$test-delay/sim.log | sed "s/^/$$test: /"; \
done; \
exit $$status
endef

# The generator votes of gen_delay: a load, a store and an external store of
# one bundle, alone and two and three at a time.
GEN_DELAY_TESTS := gen_delay-load gen_delay-store gen_delay-ext gen_delay-two gen_delay-three

vote-delay: top-vote_multi-clean top-gen_delay
	status=0; \
	( $(call vote_delay,vote_multi-clean,$(VOTE_DELAY_TESTS)) ) || status=1; \
	( $(call vote_delay,gen_delay,$(GEN_DELAY_TESTS)) ) || status=1; \
	exit $$status

# The longest vote of the specification: four pairs in one bundle, one of
# them an FMA and one a MUL32, with an external store held behind the vote.
# The MUL32 pair is broken on a lane and on the MAC result net.
# A generator vote on that external store, alone and beside the FMA pair.
VOTE_LONG_TESTS := vote_long-fma vote_long-mul32 vote_long-mul32_result vote_long-mul32_flip \
  vote_long-four vote_long-gen vote_long-gen_fma

vote-delay-long: top-vote_long-clean
	$(call vote_delay,vote_long-clean,$(VOTE_LONG_TESTS))

# A stuck-at on bit 4 of the A0 ALU that mismatches one compare in four of a
# loop, against the commit cycles of the fault-free run: each vote within 24
# extra cycles, and with the operator retired beforehand the fault-free
# cycle at every commit.
#
# A generator held or stuck in gen_vote and fault_agu is voted, marked,
# cleared, voted again and permanent, and the span after that must take the
# cycles of the fault-free run.
VOTE_STUCK_TESTS := vote_stuck_bit vote_stuck_bit-marked
GEN_STUCK_TESTS := $(foreach g,agu0 chk0 agu1 chk1 agu2 chk2,gen_vote-stuck_$(g))
AGU_STUCK_TESTS := fault_agu-stuck_l0 fault_agu-stuck_l1 fault_agu-stuck_l2

# $(call span_same,CLEAN TEST,TESTS)
define span_same
base=$$(sed -n 's/^span: \([0-9]*\) cycles from .*/\1/p' $(BUILD)/top/$(1)/sim.log); \
test -n "$$base" || { echo "$(1): no fault-free span"; exit 1; }; \
status=0; \
for test in $(2); do \
  bash dv/scripts/known_failure.sh $$test-span bash dv/scripts/run_test.sh -n $(SEED) \
    -o $(BUILD)/top/$$test-span $$test +SPAN_BASE=$$base || status=1; \
  grep "^span: " $(BUILD)/top/$$test-span/sim.log | sed "s/^/$$test: /"; \
done; \
exit $$status
endef

vote-delay-stuck: top-vote_stuck_bit-clean top-gen_vote top-fault_agu
	status=0; \
	for test in $(VOTE_STUCK_TESTS); do \
	  bash dv/scripts/run_test.sh -n $(SEED) -o $(BUILD)/top/$$test-cost $$test \
	    +CYCLE_BASE=$(BUILD)/top/vote_stuck_bit-clean/cycles.txt || status=1; \
	  grep "^cost: " $(BUILD)/top/$$test-cost/sim.log | sed "s/^/$$test: /"; \
	done; \
	( $(call span_same,gen_vote,$(GEN_STUCK_TESTS)) ) || status=1; \
	( $(call span_same,fault_agu,$(AGU_STUCK_TESTS)) ) || status=1; \
	exit $$status

vote-marked: $(addprefix kernel-,$(VOTE_MARKED_KERNELS)) vote-marked-gen

vote-marked-gen: $(addprefix kernel-,$(VOTE_MARKED_GEN_KERNELS))

# Each kernel again with one flip at six placements spread over its timed
# part, each against the fault-free run (limit 24 cycles).
VOTE_FLIP_KERNELS := arf fir_short fft

.PHONY: vote-kernel-flip

vote-kernel-flip: $(addprefix vote-kernel-flip-,$(VOTE_FLIP_KERNELS))

vote-kernel-flip-%: model-build kernel-%
	python3 dv/scripts/kernels.py flips $(BUILD)/kernels/$*.img $(BUILD)/model/ndrun \
	  > $(BUILD)/kernels/$*.flips
	status=0; n=0; \
	while read -r fault; do \
	  n=$$((n + 1)); run=$(BUILD)/kernels/$*-flip$$n; \
	  echo "$*-flip$$n: $$fault"; \
	  bash dv/scripts/run_test.sh -n $(SEED) -i $(BUILD)/kernels/$*.img -o $$run.run \
	    $* $$fault +DUMP=$$run.dump +TIMEOUT=400000 || status=1; \
	  python3 dv/scripts/kernels.py check $* $$run.dump \
	    --extra-cycles $(BUILD)/kernels/$*.dump 24 || status=1; \
	done < $(BUILD)/kernels/$*.flips; \
	exit $$status

# FAULT CAMPAIGN
# Seeded single injections on the operator result buses and the address
# generator results of the campaign kernels, each classed against the
# kernel's fault-free run as bit-identical, machine check or escape
# (dv/scripts/faults.py). faults-ci runs a fixed subset of 40 seeds that
# covers every kernel, kind and class, the generators included.
JOBS ?= $(shell nproc)
FAULT_CI_JOBS ?= 2
FAULT_SIM ?= verilator
FAULT_BUILD := $(BUILD)/faults

.PHONY: faults faults-ci vote-sweep vote-sweep-marked kernel-fir-traffic

faults: model-build verilator-build
	python3 dv/scripts/faults.py --jobs $(JOBS) --sim $(FAULT_SIM) --build $(FAULT_BUILD)

faults-ci: model-build verilator-build
	python3 dv/scripts/faults.py --ci --jobs $(FAULT_CI_JOBS) --sim $(FAULT_SIM) \
	  --build $(FAULT_BUILD)-ci

# The FIR over 4,096 samples while the DMA writes the next input block and
# reads the previous output block at the rate of one 10 Msample/s beam at
# 320 MHz, in bursts of 16 doublewords (one in every 1,024 cycles, one out
# every 512), compared with the quiet run on the same simulator. The bank
# monitor's counts of the run are reported beside the MAC rate.
# kernel-fir-dma-full runs the DMA at the slave's full rate instead, in
# bursts of 256 doublewords back to back on both channels: it writes the
# kernel's own input data back over 14 KiB of its input buffer and reads
# the ring at 0x34000.
# TRAFFIC_SIM=project runs both on the project simulator.
KERNEL_ARGS_fir_traffic := +STREAM_IN=30000,2048,1024 +STREAM_OUT=34000,4096,512
KERNEL_ARGS_fir_dma_full := +STREAM_IN=20800,1792,0 +STREAM_OUT=34000,4096,0 +STREAM_BURST=256 \
  +STREAM_KEEP +STREAM_SPLIT +DMA_DELAY=0
TRAFFIC_SIM ?= verilator
traffic_dir := $(if $(filter project,$(TRAFFIC_SIM)),kernels,vkernels)
traffic_run := $(if $(filter project,$(TRAFFIC_SIM)),kernel,vkernel)

.PHONY: kernel-fir-dma-full

# $(call traffic_check,NAME)
define traffic_check
python3 dv/scripts/kernels.py check $(1) $(BUILD)/$(traffic_dir)/$(1).dump --timed \
  --against $(BUILD)/$(traffic_dir)/fir.dump --banks $(BUILD)/$(traffic_dir)/$(1).run/sim.log
endef

kernel-fir-traffic: $(traffic_run)-fir $(traffic_run)-fir_traffic
	$(call traffic_check,fir_traffic)

kernel-fir-dma-full: $(traffic_run)-fir $(traffic_run)-fir_dma_full
	$(call traffic_check,fir_dma_full)

# DEBUG STEPS
# Kernels stepped bundle by bundle over the debug port from the reset state,
# every step compared with the model and the output checked as in a free
# run. The cycle count is not compared, because every step refills the
# pipeline.
DEBUG_STEP_KERNELS := arf fft

.PHONY: debug-steps

debug-steps: $(addprefix debug-step-,$(DEBUG_STEP_KERNELS))

debug-step-%:
	mkdir -p $(BUILD)/debug-steps
	python3 dv/scripts/kernels.py image $* $(BUILD)/debug-steps
	bash dv/scripts/run_test.sh -n $(SEED) -i $(BUILD)/debug-steps/$*.img -o $(BUILD)/debug-steps/$*.run \
	  dbg_step-$* +HOLD_FETCH +DBG=dbg_step.dbg +DUMP=$(BUILD)/debug-steps/$*.dump +TIMEOUT=2000000
	python3 dv/scripts/kernels.py check $* $(BUILD)/debug-steps/$*.dump
