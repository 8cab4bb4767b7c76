BUILD ?= ../../build/model
CC ?= gcc
CFLAGS ?= -O2 -Wall -Wextra

SOURCES := nd_model.c nd_arith.c nd_decode.c nd_pairs.c nd_lsu.c nd_branch.c nd_vote.c nd_fma.c nd_debug.c nd_gen.c
HEADERS := nd_model.h nd_model_int.h

.PHONY: all test clean

all: $(BUILD)/selftest $(BUILD)/ndrun $(BUILD)/fmacheck

test: $(BUILD)/selftest $(BUILD)/ndrun $(BUILD)/fmacheck
	$(BUILD)/selftest
	python3 fmavec.py $(BUILD)/fma
	$(BUILD)/fmacheck $(BUILD)/fma/fma_vectors.txt
	for seed in 1 2 3 4; do python3 crosscheck.py $(BUILD)/ndrun --seed $$seed --work $(BUILD) || exit 1; done

$(BUILD)/%: %.c $(SOURCES) $(HEADERS)
	mkdir -p $(BUILD)
	$(CC) $(CFLAGS) -o $@ $< $(SOURCES)

clean:
	rm -f $(BUILD)/selftest $(BUILD)/ndrun $(BUILD)/fmacheck
