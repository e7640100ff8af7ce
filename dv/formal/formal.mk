# Formal proofs, included by the top Makefile.
# Every dv/formal/<unit>/<unit>.sby is run, each of its tasks once.

BUILD_DIR ?= build
FORMAL_PROOFS := $(sort $(wildcard dv/formal/*/*.sby))
FORMAL_TIMEOUT ?= 540
FORMAL_JOBS ?= 2

.PHONY: formal

formal:
	@FORMAL_JOBS=$(FORMAL_JOBS) FORMAL_KNOWN_FAILING="$(KNOWN_FAILING_FORMAL)" \
	  dv/formal/run_formal.sh $(BUILD_DIR)/formal $(FORMAL_TIMEOUT) $(FORMAL_PROOFS)
