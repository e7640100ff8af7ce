# Line, branch and cover-property coverage of the RTL, measured with Verilator.
# Every registered simulator test runs once, with its first seed, in a build
# with coverage counters. Tests that share a top and a file list share a build.

COVERAGE_DIR := $(BUILD_DIR)/coverage

# top_full_matrix: the full-size chip needs about 9 GB and 9 minutes under
# Verilator, and its modules are the ones the reduced chip sizes measure
COVERAGE_SKIP := top_full_matrix

COVERAGE_TESTS := $(filter-out $(COVERAGE_SKIP),$(foreach test,$(TESTS),$(if $(filter c,$($(test)_KIND)),,$(test))))
coverage_build = $($(1)_TOP)-$(basename $(notdir $($(1)_FILES)))
coverage_seed = $(firstword $($(1)_SEEDS))
COVERAGE_BUILDS := $(sort $(foreach test,$(COVERAGE_TESTS),$(call coverage_build,$(test))))
coverage_first_test = $(firstword $(foreach test,$(COVERAGE_TESTS),$(if $(filter $(1),$(call coverage_build,$(test))),$(test))))

COVERAGE_BUILD_TARGETS := $(addprefix coverage-build/,$(COVERAGE_BUILDS))
COVERAGE_RUN_TARGETS := $(addprefix coverage-run/,$(COVERAGE_TESTS))
.PHONY: coverage $(COVERAGE_BUILD_TARGETS) $(COVERAGE_RUN_TARGETS)

coverage: $(COVERAGE_RUN_TARGETS)
	@dv/coverage/report.py --results $(COVERAGE_DIR) \
	  --exclusions dv/coverage/exclusions.tsv \
	  --skipped "$(COVERAGE_SKIP)" \
	  $(foreach test,$(COVERAGE_TESTS),$(test)/$(call coverage_seed,$(test)))

define coverage_build_rule
coverage-build/$(1):
	@dv/coverage/build.sh $(COVERAGE_DIR)/build/$(1) $($(2)_TOP) $($(2)_FILES) $($(2)_C)
endef
$(foreach build,$(COVERAGE_BUILDS),$(eval $(call coverage_build_rule,$(build),$(call coverage_first_test,$(build)))))

define coverage_run_rule
coverage-run/$(1): coverage-build/$(call coverage_build,$(1))
	@dv/coverage/run.sh $(COVERAGE_DIR)/run/$(1)/$(call coverage_seed,$(1)) $(or $($(1)_TIMEOUT),$(TEST_TIMEOUT)) \
	  "$(1) seed $(call coverage_seed,$(1))" $(COVERAGE_DIR)/build/$(call coverage_build,$(1))/Vtb \
	  +verilator+rand+reset+2 +verilator+seed+$(call coverage_seed,$(1)) $($(1)_ARGS)
endef
$(foreach test,$(COVERAGE_TESTS),$(eval $(call coverage_run_rule,$(test))))
