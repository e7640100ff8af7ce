# Mutation test, included by the top Makefile after dv/mk/test.mk.
# make mutants [MUTANT_IDS="m01 m02"] runs the rows marked ci=yes (or the
# rows named) of dv/mutants/mutants.tsv, each on its own copy of the RTL.
# Every baseline and mutant is a job of its own, so give make -j.

ifndef MUTANTS_MK
MUTANTS_MK := 1

MUTANT_IDS ?=
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_BUILD := $(BUILD_DIR)/mutants

# ID:TEST of every row to run. The rows of accepted survivors come first,
# because their equivalence proofs are the longest jobs.
MUTANT_PLAN := $(shell awk -F'\t' -v ids=" $(strip $(MUTANT_IDS)) " ' \
  /^\#/ || $$1 == "id" || NF < 9 { next } ; \
  ids == "  " ? $$9 == "yes" : index(ids, " " $$1 " ") { \
    if ($$10 != "") waived = waived " " $$1 ":" $$8; else plain = plain " " $$1 ":" $$8 } ; \
  END { print waived plain }' $(MUTANT_TABLE) 2> /dev/null)
MUTANT_RUNS := $(foreach entry,$(MUTANT_PLAN),$(firstword $(subst :, ,$(entry))))

.PHONY: mutants mutant-info mutant-setup

mutant_report = KNOWN_SURVIVORS="$(KNOWN_SURVIVORS)" dv/mutants/run.sh --step report $(MUTANT_BUILD) $(MUTANT_RUNS)

mutants: $(addprefix mutant-run/,$(MUTANT_RUNS))
	@$(mutant_report)

mutant-setup:
	@dv/mutants/run.sh --step setup $(MUTANT_BUILD)

# A baseline is the run of its test in make test, the same test, build and
# seed on the unchanged RTL, so it depends on those runs and reads their results
mutant_field = $(word $(2),$(subst :, ,$(1)))

define mutant_baseline_rule
.PHONY: mutant-baseline/$(1)
mutant-baseline/$(1): mutant-setup $(addprefix sim-run/$(1)/,$($(1)_SEEDS))
	@dv/mutants/run.sh --step baseline $(MUTANT_BUILD) $(1) $(addprefix $(SIM_RESULTS)/$(1)/,$($(1)_SEEDS))
endef

define mutant_rule
.PHONY: mutant-run/$(1)
mutant-run/$(1): mutant-baseline/$(2)
	@MUTANT_DPI_BUILD=$(DPI_BUILD) dv/mutants/run.sh --step mutant $(MUTANT_BUILD) $(1)
endef
$(foreach test,$(sort $(foreach entry,$(MUTANT_PLAN),$(call mutant_field,$(entry),2))),$(eval $(call mutant_baseline_rule,$(test))))
$(foreach entry,$(MUTANT_PLAN),$(eval $(call mutant_rule,$(call mutant_field,$(entry),1),$(call mutant_field,$(entry),2))))

# Top, file list and seeds of test T, for the runner
mutant-info:
	@echo "$($(T)_TOP) $($(T)_FILES) $($(T)_SEEDS)"

endif
