# Test registry and runners, included by the top Makefile.
#
# Each test registers itself in dv/<area>/<name>/test.mk:
#   TESTS += NAME
#   NAME_TOP := testbench top module
#   NAME_FILES := file list, paths from the repository root
#   NAME_C := C sources for DPI (may be empty)
#   NAME_SEEDS := fixed seeds, one run each
#   NAME_ARGS := plusargs
#   NAME_TWOSTATE_DUT := module started from a random two-state value (optional)
#   NAME_TIMEOUT := wall-clock limit of one run in seconds (optional)
#   NAME_FOUR_STATE := 1 for a test that needs X values, which Verilator skips
#   NAME_KIND := c for a standalone C test: NAME_C holds its sources with
#                main(), and it is linked and run once a seed without the
#                simulator
#   NAME_VERILATOR_FLAT := 1 for a flat Verilator build where the top would
#                otherwise keep its cores in blocks (optional)
#   NAME_HEAVY := 1 for a run that takes the memory lock alone (optional)
#   NAME_BUILD_THREADS := compile workers of the simulator in each run
#                (optional, SIM_BUILD_THREADS if unset)
# A run passes when the simulator exits 0 and the log holds "TEST PASSED".
# Runs start in the repository root and get +run_dir=DIR for files they write.

TESTS :=
include dv/known_failing.mk
TEST_FRAGMENTS := $(sort $(filter-out dv/mk/test.mk,$(wildcard dv/*/test.mk)) $(wildcard dv/*/*/test.mk))
include $(TEST_FRAGMENTS)

T ?=
TEST_TIMEOUT ?= 600

# The simulator compiles the design in worker threads while it runs. With
# its default count the workers took half or more of a chip run's processor
# time without shortening the run (top_mode_sweep seed 2 took 58 s against
# 29 s, top_fine_random_64_sparse 280 s against 92 s), so every run gets one
# worker. With none, a short run such as top_single_hit took longer.
SIM_BUILD_THREADS ?= 1
SELECTED_TESTS := $(if $(strip $(T)),$(T),$(TESTS))
UNKNOWN_TESTS := $(filter-out $(TESTS),$(SELECTED_TESTS))
TEST_RUNS := $(foreach test,$(SELECTED_TESTS),$(foreach seed,$($(test)_SEEDS),$(test)/$(seed)))
ALL_TEST_RUNS := $(foreach test,$(TESTS),$(foreach seed,$($(test)_SEEDS),$(test)/$(seed)))
HDL_TESTS := $(foreach test,$(SELECTED_TESTS),$(if $(filter c,$($(test)_KIND)),,$(test)))
HDL_RUNS := $(foreach test,$(HDL_TESTS),$(foreach seed,$($(test)_SEEDS),$(test)/$(seed)))

SIM_RESULTS := $(BUILD_DIR)/sim
VERILATOR_RESULTS := $(BUILD_DIR)/verilator

run_test = $(patsubst %/,%,$(dir $(1)))
run_seed = $(notdir $(1))
run_timeout = $(or $($(call run_test,$(1))_TIMEOUT),$(TEST_TIMEOUT))

.PHONY: test test-verilator test-list test-check-names

test-check-names:
	@if [ -n "$(strip $(UNKNOWN_TESTS))" ]; then \
	  echo "unknown test: $(UNKNOWN_TESTS)"; echo "0 passed, 1 failed"; exit 1; fi

test-list:
	@for test in $(TESTS); do echo $$test; done

# Main simulator
# Every run has a rule, whatever T selects, because the mutant baselines name
# the runs of their tests
SIM_RUN_TARGETS := $(addprefix sim-run/,$(TEST_RUNS))
SIM_RULE_TARGETS := $(addprefix sim-run/,$(ALL_TEST_RUNS))
.PHONY: $(SIM_RULE_TARGETS)

# The longest runs start first, so that none of them is left to run alone at
# the end of a parallel run. The full-size test comes after the others,
# because it takes the memory lock alone, and a lint of make ci that waits for
# the lock holds its job slot idle all that time. With two job slots the lints
# have ended by then.
SIM_FIRST_TESTS := top_full_height_counters top_full_height top_random_mix_64 \
  top_matrix_read_order top_matrix_read_same_core top_hit_counters top_resync_full_table \
  top_mode_sweep top_table_full_counters top_full_matrix
SIM_FIRST_RUNS := $(foreach test,$(SIM_FIRST_TESTS),$(filter $(test)/%,$(TEST_RUNS)))

test: test-check-names $(addprefix sim-run/,$(SIM_FIRST_RUNS)) $(SIM_RUN_TARGETS)
	@KNOWN_FAILING="$(KNOWN_FAILING)" dv/mk/summary.sh $(SIM_RESULTS) $(TEST_RUNS)

run_kind = $($(call run_test,$(1))_KIND)
run_build_threads = $(call sim_build_threads_option,$(or $($(call run_test,$(1))_BUILD_THREADS),$(SIM_BUILD_THREADS)))

# DPI libraries
# The C sources of a test are built once into a library that every run of
# every test naming the same list loads, rather than compiled again by the
# simulator in each run. A library is named by a hash of its source list and
# flags, so it only ever serves that list, and it is rebuilt when any of its
# sources or any header under dv/ changes.
DPI_BUILD := $(BUILD_DIR)/dpi
DPI_HEADERS := $(wildcard dv/*/*.h dv/*/*/*.h)
dpi_key = $(subst $(eval) ,+,$(strip $(1)))
DPI_LISTS := $(sort $(foreach test,$(TESTS),$(if $(filter c,$($(test)_KIND)),,$(if $(strip $($(test)_C)),$(call dpi_key,$($(test)_C))))))
$(foreach list,$(DPI_LISTS),$(eval dpi_name_$(list) := $(shell printf '%s %s' '$(list)' '$(SIM_DPI_CFLAGS)' | md5sum | cut -c1-16)))
dpi_library = $(if $(strip $(1)),$(DPI_BUILD)/$(dpi_name_$(call dpi_key,$(1))).so)
run_dpi_library = $(if $(filter c,$(call run_kind,$(1))),,$(call dpi_library,$($(call run_test,$(1))_C)))

define dpi_library_rule
$(DPI_BUILD)/$(dpi_name_$(1)).so: $(subst +, ,$(1)) $(DPI_HEADERS)
	@mkdir -p $(DPI_BUILD)
	@cc $(SIM_DPI_CFLAGS) -o $$@.$$$$$$$$ $(subst +, ,$(1)) -lm && mv -f $$@.$$$$$$$$ $$@
endef
$(foreach list,$(DPI_LISTS),$(eval $(call dpi_library_rule,$(list))))
$(foreach run,$(ALL_TEST_RUNS),$(if $(call run_dpi_library,$(run)),$(eval sim-run/$(run): $(call run_dpi_library,$(run)))))

# Standalone C tests
# Every source is compiled once into an object, so the model's sources that
# all these tests link are not compiled again for each of them. A failed
# compile leaves no object and does not stop make, so the runs that need the
# object fail at their link and are counted.
C_TEST_BUILD := $(BUILD_DIR)/ctest
C_TEST_CFLAGS := -O2 -Wall -Wextra -std=gnu11 -Idv/model
C_TEST_SOURCES := $(sort $(foreach test,$(TESTS),$(if $(filter c,$($(test)_KIND)),$($(test)_C))))
c_test_objects = $(patsubst %.c,$(C_TEST_BUILD)/%.o,$(1))
run_c_objects = $(call c_test_objects,$($(call run_test,$(1))_C))

$(call c_test_objects,$(C_TEST_SOURCES)): $(C_TEST_BUILD)/%.o: %.c $(DPI_HEADERS)
	@mkdir -p $(@D)
	@rm -f $@
	-@gcc $(C_TEST_CFLAGS) -c -o $@ $<
$(foreach run,$(ALL_TEST_RUNS),$(if $(filter c,$(call run_kind,$(run))),$(eval sim-run/$(run): $(call run_c_objects,$(run)))))

$(SIM_RULE_TARGETS): sim-run/%: test-check-names
	@mkdir -p $(BUILD_DIR)
	@dv/mk/run_one.sh $(SIM_RESULTS)/$* $(call run_timeout,$*) "$(call run_test,$*) seed $(call run_seed,$*)" -- \
	  $(if $($(call run_test,$*)_HEAVY),flock $(HEAVY_LOCK)) $(if $(filter c,$(call run_kind,$*)),dv/mk/run_c.sh $(SIM_RESULTS)/$* $(call run_seed,$*) $(call run_c_objects,$*),$(call sim_command,$($(call run_test,$*)_TOP),$($(call run_test,$*)_FILES),$(if $(call run_dpi_library,$*),$(call sim_dpi_library_option,$(call run_dpi_library,$*))),$(call run_seed,$*),$($(call run_test,$*)_TWOSTATE_DUT),$($(call run_test,$*)_ARGS) $(call run_build_threads,$*) +run_dir=$(SIM_RESULTS)/$*))

# Verilator
# Tests that name the same top and file list share one build, and the coverage
# report reads the runs of test-verilator. Every build carries line, branch and
# cover counters, so each run writes its counts.
# top_full_matrix: Verilator was killed in 24 GiB reading the full matrix,
# which holds no module that the reduced chip sizes lack.
VERILATOR_SKIP_SIZE := top_full_matrix
VERILATOR_SKIP_FOUR_STATE := $(foreach test,$(HDL_TESTS),$(if $($(test)_FOUR_STATE),$(test)))
VERILATOR_SKIP := $(VERILATOR_SKIP_SIZE) $(VERILATOR_SKIP_FOUR_STATE)
VERILATOR_TESTS := $(filter-out $(VERILATOR_SKIP),$(HDL_TESTS))
VERILATOR_RUNS := $(foreach test,$(VERILATOR_TESTS),$(foreach seed,$($(test)_SEEDS),$(test)/$(seed)))

# Chip, column, matrix and matrix sums builds verilate and compile the core
# once, as a hierarchical block, rather than once an instance. A testbench cannot reach
# into a block, so a test that forces a register inside a core gets a flat
# build of its own. The chip testbench refuses the token upset in a block build.
VERILATOR_BLOCK_TOPS := tb_top tb_module tb_column tb_matrix tb_matrix_sums
VERILATOR_BLOCK_ARGS := --hierarchical dv/mk/verilator_core.vlt +define+TB_CORE_BLOCK

# The upset clears the token register of one core
top_token_upset_VERILATOR_FLAT := 1

verilator_block = $(if $(filter 1,$($(1)_VERILATOR_FLAT)),,$(filter $(VERILATOR_BLOCK_TOPS),$($(1)_TOP)))
verilator_args = $(if $(call verilator_block,$(1)),$(VERILATOR_BLOCK_ARGS))
verilator_build = $($(1)_TOP)-$(subst /,.,$(basename $($(1)_FILES)))-$(if $(call verilator_block,$(1)),block,flat)
verilator_binary = $(VERILATOR_RESULTS)/build/$(call verilator_build,$(1))/Vtb
VERILATOR_BUILDS := $(sort $(foreach test,$(VERILATOR_TESTS),$(call verilator_build,$(test))))
verilator_first_test = $(firstword $(foreach test,$(VERILATOR_TESTS),$(if $(filter $(1),$(call verilator_build,$(test))),$(test))))

# A shared build links the C sources of its first test, so the others must name the same
verilator_first_c = $(strip $($(call verilator_first_test,$(call verilator_build,$(1)))_C))
verilator_c_differs = $(filter-out $(strip $($(1)_C)),$(call verilator_first_c,$(1)))$(filter-out $(call verilator_first_c,$(1)),$(strip $($(1)_C)))
$(foreach test,$(VERILATOR_TESTS),$(if $(call verilator_c_differs,$(test)),$(error $(test) shares a Verilator build but names other C sources)))

VERILATOR_BUILD_TARGETS := $(addprefix verilator-build/,$(VERILATOR_BUILDS))
VERILATOR_RUN_TARGETS := $(addprefix verilator-run/,$(VERILATOR_RUNS))
.PHONY: $(VERILATOR_BUILD_TARGETS) $(VERILATOR_RUN_TARGETS) verilator-skipped

test-verilator: test-check-names verilator-skipped $(VERILATOR_RUN_TARGETS)
	@KNOWN_FAILING="$(KNOWN_FAILING) $(KNOWN_FAILING_VERILATOR)" dv/mk/summary.sh $(VERILATOR_RESULTS) $(VERILATOR_RUNS)

verilator-skipped:
	@for test in $(filter $(VERILATOR_SKIP_SIZE),$(HDL_TESTS)); do echo "SKIP   $$test (too large for Verilator)"; done
	@for test in $(VERILATOR_SKIP_FOUR_STATE); do echo "SKIP   $$test (needs four-state values)"; done

# A build is redone when any source of any testbench has changed since, and
# every time after a failed one, which leaves no binary
VERILATOR_SOURCES := $(wildcard rtl/*.f rtl/*/*.sv rtl/*/*.svh dv/tb/* dv/module/* dv/model/*.[ch] \
  dv/unit/*/*.f dv/unit/*/*.sv dv/unit/*/*.svh dv/unit/*/*.c dv/top/*/*.f \
  dv/formal/*/*.f dv/formal/*/*.sv dv/mk/*.vlt) dv/mk/verilator_build.sh dv/mk/verilator_block_start.awk

# One small build goes first and fills the compiler cache with the runtime,
# so that builds started side by side find it there. Its failure leaves
# no binary but still lets the others start.
VERILATOR_CACHE_FIRST := $(if $(filter cells,$(VERILATOR_TESTS)),$(call verilator_build,cells))
verilator_cache_first = $(if $(filter-out $(1),$(VERILATOR_CACHE_FIRST)),$(VERILATOR_RESULTS)/build/$(VERILATOR_CACHE_FIRST)/Vtb)

# Block builds of one testbench verilate the core to the same C++, and so do
# those of the column, matrix and matrix sums testbenches. The first block
# build of each group goes ahead of the others, which then take the core's
# objects from the compiler cache instead of compiling them side by side.
VERILATOR_SAME_CORE := tb_column tb_matrix tb_matrix_sums
verilator_core_group = $(if $(filter $(VERILATOR_SAME_CORE),$(1)),$(firstword $(VERILATOR_SAME_CORE)),$(1))
verilator_build_top = $($(call verilator_first_test,$(1))_TOP)
VERILATOR_BLOCK_BUILDS := $(filter %-block,$(VERILATOR_BUILDS))
verilator_core_first = $(firstword $(foreach build,$(VERILATOR_BLOCK_BUILDS),$(if \
  $(filter $(call verilator_core_group,$(call verilator_build_top,$(1))),$(call verilator_core_group,$(call verilator_build_top,$(build)))),$(build))))
verilator_core_wait = $(if $(filter $(1),$(VERILATOR_BLOCK_BUILDS)),$(addprefix $(VERILATOR_RESULTS)/build/,$(addsuffix /Vtb,$(filter-out $(1),$(call verilator_core_first,$(1))))))

define verilator_build_rule
verilator-build/$(1): $(VERILATOR_RESULTS)/build/$(1)/Vtb

$(VERILATOR_RESULTS)/build/$(1)/Vtb: $(VERILATOR_SOURCES) | test-check-names $(call verilator_cache_first,$(1)) $(call verilator_core_wait,$(1))
	@CCACHE_DIR=$(abspath $(VERILATOR_RESULTS))/ccache dv/mk/verilator_build.sh $(VERILATOR_RESULTS)/build/$(1) $($(2)_TOP) $($(2)_FILES) $($(2)_C) \
	  -- $(call verilator_args,$(2))
endef
$(foreach build,$(VERILATOR_BUILDS),$(eval $(call verilator_build_rule,$(build),$(call verilator_first_test,$(build)))))

define verilator_run_rule
verilator-run/$(1): verilator-build/$(call verilator_build,$(call run_test,$(1)))
	@dv/mk/verilator_run.sh $(VERILATOR_RESULTS)/$(1) $(call run_timeout,$(1)) "$(call run_test,$(1)) seed $(call run_seed,$(1))" \
	  $(call verilator_binary,$(call run_test,$(1))) +verilator+rand+reset+2 +verilator+seed+$(call run_seed,$(1)) $($(call run_test,$(1))_ARGS)
endef
$(foreach run,$(VERILATOR_RUNS),$(eval $(call verilator_run_rule,$(run))))
