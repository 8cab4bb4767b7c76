ROOT := $(abspath .)
BUILD := $(ROOT)/build
SEED ?= 1

include tools/tools.mk

TOP_F := rtl/nd_top.f
PROOF_DEFINE := ND_PROOF
VLT_WAIVERS := rtl/lint_waivers.vlt

UNIT_DIRS := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/tb.f))))
UNIT_TESTS := $(UNIT_DIRS) $(patsubst tb_%.f,%,$(notdir $(wildcard dv/unit/*/tb_*.f)))

.PHONY: all lint lint-verilator lint-slang elab test unit top-tests clean
all: lint elab test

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
test: unit top-tests

unit: $(addprefix unit-,$(UNIT_TESTS))

unit-%:
	mkdir -p $(BUILD)/unit/$*
	dir=$(firstword $(subst _, ,$*)); \
	list=dv/unit/$$dir/tb.f; [ "$$dir" = "$*" ] || list=dv/unit/$$dir/tb_$*.f; \
	if [ -f dv/unit/$$dir/gen.py ]; then python3 dv/unit/$$dir/gen.py $(BUILD)/unit/$*; fi; \
	cd $(BUILD)/unit/$* && $(SIM_RUN) -F $(ROOT)/$$list $(SIM_TOP) tb_$* $(SIM_SEED) $(SEED) +OUTDIR=$(BUILD)/unit/$*

top-tests:

clean:
	rm -rf $(BUILD)
