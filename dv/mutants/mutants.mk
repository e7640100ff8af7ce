# Mutation test, included by the top Makefile after dv/mk/test.mk.
# make mutants [MUTANT_IDS="m01 m02"] runs the rows marked ci=yes (or the
# rows named) of dv/mutants/mutants.tsv, each on its own copy of the RTL.

ifndef MUTANTS_MK
MUTANTS_MK := 1

MUTANT_IDS ?=
MUTANT_JOBS ?= $(shell nproc 2> /dev/null || echo 2)

.PHONY: mutants mutant-info

mutants:
	@KNOWN_SURVIVORS="$(KNOWN_SURVIVORS)" dv/mutants/run.sh $(BUILD_DIR)/mutants $(MUTANT_JOBS) $(MUTANT_IDS)

# Top, file list and seeds of test T, for the runner
mutant-info:
	@echo "$($(T)_TOP) $($(T)_FILES) $($(T)_SEEDS)"

endif
