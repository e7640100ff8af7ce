# Mutation test, included by the top Makefile after dv/mk/test.mk.
# make mutants [MUTANT_IDS="m01 m02"] runs the rows marked ci=yes (or the
# rows named) of dv/mutants/mutants.tsv, each on its own copy of the RTL.
# Every baseline and mutant is a job of its own, so give make -j.

ifndef MUTANTS_MK
MUTANTS_MK := 1

MUTANT_IDS ?=
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_BUILD := $(BUILD_DIR)/mutants

# ID:TEST of every row to run. The waived rows come first, because their
# equivalence proofs are the longest jobs.
MUTANT_PLAN := $(shell awk -F'\t' -v ids=" $(strip $(MUTANT_IDS)) " ' \
  /^\#/ || $$1 == "id" || NF < 9 { next } ; \
  ids == "  " ? $$9 == "yes" : index(ids, " " $$1 " ") { \
    if ($$10 != "") waived = waived " " $$1 ":" $$8; else plain = plain " " $$1 ":" $$8 } ; \
  END { print waived plain }' $(MUTANT_TABLE) 2> /dev/null)
MUTANT_RUNS := $(foreach entry,$(MUTANT_PLAN),$(firstword $(subst :, ,$(entry))))

.PHONY: mutants mutant-info mutant-setup

mutants: $(addprefix mutant-run/,$(MUTANT_RUNS))
	@KNOWN_SURVIVORS="$(KNOWN_SURVIVORS)" dv/mutants/run.sh --step report $(MUTANT_BUILD) $(MUTANT_RUNS)

mutant-setup:
	@dv/mutants/run.sh --step setup $(MUTANT_BUILD)

# Every other baseline waits for the one of the first row, so that make gives
# the next free slot to the first mutant rather than to another baseline
mutant_field = $(word $(2),$(subst :, ,$(1)))
MUTANT_FIRST_TEST := $(call mutant_field,$(firstword $(MUTANT_PLAN)),2)

define mutant_baseline_rule
.PHONY: mutant-baseline/$(1)
mutant-baseline/$(1): mutant-setup $(if $(filter-out $(MUTANT_FIRST_TEST),$(1)),| mutant-baseline/$(MUTANT_FIRST_TEST))
	@dv/mutants/run.sh --step baseline $(MUTANT_BUILD) $(1)
endef

define mutant_rule
.PHONY: mutant-run/$(1)
mutant-run/$(1): mutant-baseline/$(2)
	@dv/mutants/run.sh --step mutant $(MUTANT_BUILD) $(1)
endef
$(foreach test,$(sort $(foreach entry,$(MUTANT_PLAN),$(call mutant_field,$(entry),2))),$(eval $(call mutant_baseline_rule,$(test))))
$(foreach entry,$(MUTANT_PLAN),$(eval $(call mutant_rule,$(call mutant_field,$(entry),1),$(call mutant_field,$(entry),2))))

# Top, file list and seeds of test T, for the runner
mutant-info:
	@echo "$($(T)_TOP) $($(T)_FILES) $($(T)_SEEDS)"

endif
