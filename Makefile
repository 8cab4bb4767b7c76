ROOT := $(abspath .)
BUILD := $(ROOT)/build
SEED ?= 1

include tools/tools.mk

TOP_F := rtl/nd_top.f
PROOF_DEFINE := ND_PROOF
VLT_WAIVERS := rtl/lint_waivers.vlt

UNIT_DIRS := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/tb.f))))
UNIT_TESTS := $(UNIT_DIRS) $(patsubst tb_%.f,%,$(notdir $(wildcard dv/unit/*/tb_*.f)))

.PHONY: tools-check all ci lint lint-verilator lint-slang elab test unit model-test top-tests top-random verilator-tests \
  mutants mutant-equiv mutants-ci clean
all: lint elab test

# CI: lint, elaboration, tests and the mutants of the units that have joined
ci: lint elab test verilator-tests mutants-ci

# TOOLS
# A missing tool fails the run here rather than as a skipped step later.
tools-check:
	for tool in verilator slang $(SIM) $(SYN); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall $(VLT_WAIVERS) -F $(TOP_F) --top-module nd_top
	verilator --lint-only -Wall $(VLT_WAIVERS) +define+$(PROOF_DEFINE) -F $(TOP_F) --top-module nd_top

lint-slang:
	slang --quiet -F $(TOP_F) --top nd_top
	slang --quiet -D$(PROOF_DEFINE) -F $(TOP_F) --top nd_top

# ELABORATION
elab:
	mkdir -p $(BUILD)/elab
	$(ELAB_RUN) $(ELAB_TOP) nd_top -F $(TOP_F)
	$(ELAB_RUN) $(ELAB_TOP) nd_top -D $(PROOF_DEFINE) -F $(TOP_F)

# TESTS
test: unit model-test agu-rtl known-rtl top-tests

model-test:
	$(MAKE) -C dv/model test BUILD=$(BUILD)/model

unit: $(addprefix unit-,$(UNIT_TESTS))

unit-%:
	mkdir -p $(BUILD)/unit/$*
	dir=$(firstword $(subst _, ,$*)); \
	list=dv/unit/$$dir/tb.f; [ "$$dir" = "$*" ] || list=dv/unit/$$dir/tb_$*.f; \
	if [ -f dv/unit/$$dir/gen.py ]; then python3 dv/unit/$$dir/gen.py $(BUILD)/unit/$*; fi; \
	cd $(BUILD)/unit/$* && $(SIM_RUN) -F $(ROOT)/$$list $(SIM_TOP) tb_$* $(SIM_SEED) $(SEED) +OUTDIR=$(BUILD)/unit/$*

# TOP-LEVEL TESTS
TOP_TESTS := $(sort $(basename $(notdir $(wildcard dv/tests/cases/*.s dv/tests/cases/*.args))))
KERNEL_TESTS := fir fir_short fir_short_mac1 arf arf_alu2 arf_alu3 arf_mac3 fft fft_mac0 fft256 \
  biquad biquad_fma0 biquad_fma2 fmalat
KERNEL_BASE_fir_short_mac1 := fir_short
KERNEL_BASE_arf_alu2 := arf
KERNEL_BASE_arf_alu3 := arf
KERNEL_BASE_arf_mac3 := arf
KERNEL_BASE_fft_mac0 := fft
KERNEL_BASE_biquad_fma0 := biquad
KERNEL_BASE_biquad_fma2 := biquad

top-tests: $(addprefix top-,$(TOP_TESTS)) $(addprefix kernel-,$(KERNEL_TESTS)) top-random

top-%:
	bash dv/scripts/run_test.sh -n $(SEED) -o $(BUILD)/top/$* $*

# RANDOM PROGRAMS
# One run per line of dv/tests/cases/random_seeds.txt: the words before the
# first plusarg go to randprog.py, @label in a plusarg is replaced by that
# label's address.
RANDOM_LIST := dv/tests/cases/random_seeds.txt

top-random:
	mkdir -p $(BUILD)/random
	status=0; \
	while read -r seed rest; do \
	  case $$seed in ''|'#'*) continue;; esac; \
	  name=random_$$seed; base=$(BUILD)/random/$$name; \
	  gen=""; plus=""; \
	  for word in $$rest; do case $$word in +*) plus="$$plus $$word";; *) gen="$$gen $$word";; esac; done; \
	  python3 dv/scripts/randprog.py --seed $$seed $$gen -o $$base.s && \
	  python3 dv/scripts/ndasm.py $$base.s -o $$base.img -m $$base.map || exit 1; \
	  for label in $$(echo "$$plus" | grep -o '@[A-Za-z_][A-Za-z0-9_]*' | sort -u); do \
	    address=$$(awk -v name=$${label#@} '$$1 == name { print $$2 }' $$base.map); \
	    [ -n "$$address" ] || { echo "$$name: no label $$label"; exit 1; }; \
	    plus=$$(echo "$$plus" | sed "s/$$label/$$address/g"); \
	  done; \
	  dv/scripts/run_test.sh -o $$base -i $$base.img $$name $$plus || status=1; \
	done < $(RANDOM_LIST); \
	exit $$status

# the same tests on Verilator, which shares one build
verilator-tests: $(addprefix vtop-,$(TOP_TESTS))

vtop-%:
	bash dv/scripts/run_test.sh -v -n $(SEED) -o $(BUILD)/vtop/$* $*

.SECONDEXPANSION:
kernel-%: $$(if $$(KERNEL_BASE_$$*),kernel-$$(KERNEL_BASE_$$*))
	mkdir -p $(BUILD)/kernels
	python3 dv/scripts/kernels.py image $* $(BUILD)/kernels
	bash dv/scripts/run_test.sh -n $(SEED) -i $(BUILD)/kernels/$*.img -o $(BUILD)/kernels/$*.run $* \
	  +DUMP=$(BUILD)/kernels/$*.dump +TIMEOUT=400000
	python3 dv/scripts/kernels.py check $* $(BUILD)/kernels/$*.dump --timed \
	  $(if $(KERNEL_BASE_$*),--same-cycles $(BUILD)/kernels/$(KERNEL_BASE_$*).dump)

SYN_DIR := $(BUILD)/syn
SYN_UNITS_KEPT := nd_fetch nd_core nd_aslot nd_commit nd_mem nd_axi_slv nd_axi_mst
SYN_UNIT_CELLS := fetch=u_fetch/* aslot=u_core/g_aslot* commit=u_core/u_commit/* core=u_core/* \
  mem=u_mem/* bus=u_axi_*
MEM_F := rtl/pkg.f rtl/lib.f rtl/lsu.f

.PHONY: synth synth-mem synth-fma netlist-mem agu-rtl netlist-top known-rtl

# SYNTHESIS
synth:
	mkdir -p $(SYN_DIR)/top
	cd $(SYN_DIR)/top && $(SYN_RUN) top nd_top out $(SYN_DIR)/top sdc $(ROOT)/syn/nd_top.sdc \
	  list $(ROOT)/$(TOP_F) define ND_RAM_MACRO $(foreach m,$(SYN_UNITS_KEPT),keep $(m)) \
	  $(foreach u,$(SYN_UNIT_CELLS),unit '$(u)') > synth.log 2>&1 || { tail -20 synth.log; exit 1; }
	python3 dv/netlist/check_agu.py $(SYN_DIR)/top/nd_top.v
	$(SYN_UNITS) nd_top $(SYN_DIR)/top > $(SYN_DIR)/top/units.txt
	cat $(SYN_DIR)/top/results.txt $(SYN_DIR)/top/units.txt

synth-mem:
	mkdir -p $(SYN_DIR)/mem
	cd $(SYN_DIR)/mem && $(SYN_RUN) top nd_mem out $(SYN_DIR)/mem sdc $(ROOT)/syn/nd_mem.sdc \
	  $(foreach f,$(MEM_F),list $(ROOT)/$(f)) define ND_RAM_MACRO \
	  > synth.log 2>&1 || { tail -20 synth.log; exit 1; }
	python3 dv/netlist/check_agu.py $(SYN_DIR)/mem/nd_mem.v

synth-fma:
	mkdir -p $(SYN_DIR)/fma
	cd $(SYN_DIR)/fma && $(SYN_RUN) top nd_fma out $(SYN_DIR)/fma sdc $(ROOT)/syn/nd_fma.sdc \
	  list $(ROOT)/rtl/pkg.f list $(ROOT)/rtl/aslot.f > synth.log 2>&1 || { tail -20 synth.log; exit 1; }
	cat $(SYN_DIR)/fma/results.txt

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

netlist-top: synth
	test -n "$(NETLIST_CELLS)"
	mkdir -p $(SYN_DIR)/netlist-top
	cd $(SYN_DIR)/netlist-top && $(SIM_RUN) $(NETLIST_SIM_FLAGS) $(NETLIST_CELLS) \
	  $(SYN_DIR)/top/nd_top.v -F $(ROOT)/dv/netlist/tb_top_netlist.f \
	  $(SIM_TOP) tb_top_netlist $(SIM_SEED) $(SEED)

known-rtl:
	mkdir -p $(SYN_DIR)/known-rtl
	cd $(SYN_DIR)/known-rtl && $(SIM_RUN) -F $(ROOT)/dv/netlist/tb_top_rtl.f \
	  $(SIM_TOP) tb_top_netlist $(SIM_SEED) $(SEED)

# MUTANTS
# Units whose own tests pass take part in CI with their rows of the table.
MUTANT_UNITS := fetch issue aslot commit lsu bus
comma := ,
empty :=
space := $(empty) $(empty)

mutants:
	python3 dv/scripts/mutants.py run

# the equivalence proof of the one survivor that no test can catch
mutant-equiv:
	mkdir -p $(BUILD)/mutants/m17-equiv $(BUILD)/mutants/eqy
	python3 dv/scripts/mutants.py apply 17 $(BUILD)/mutants/m17-equiv/nd_lsu.sv
	sed 's#@ROOT@#$(ROOT)#g; s#@BUILD@#$(BUILD)#g' dv/mutants/m17.eqy > $(BUILD)/mutants/eqy/m17.eqy
	rm -rf $(BUILD)/mutants/eqy/m17
	eqy -f $(BUILD)/mutants/eqy/m17.eqy -d $(BUILD)/mutants/eqy/m17

mutants-ci:
	python3 dv/scripts/mutants.py run --units $(subst $(space),$(comma),$(MUTANT_UNITS))

clean:
	rm -rf $(BUILD)
