# Formal proofs, included by the top Makefile.
# Every dv/formal/<unit>/<unit>.sby is run, each of its tasks once.

BUILD_DIR ?= build
FORMAL_PROOFS := $(sort $(wildcard dv/formal/*/*.sby))
FORMAL_TIMEOUT ?= 540

.PHONY: formal

formal:
	@dv/formal/run_formal.sh $(BUILD_DIR)/formal $(FORMAL_TIMEOUT) $(FORMAL_PROOFS)
