# Line, branch and cover coverage of the RTL, measured with Verilator over the
# runs of test-verilator, and the chip testbench's covergroups.

# Chip sizes left out of the coverage runs, to keep CI short. They hold no
# module that the 16 x 16 and 32 x 32 builds lack, and the full size does not
# fit in memory. Override with an empty list for a full run.
COVERAGE_SKIP_SIZES ?= 64x64 384x16 384x400
coverage_size_skipped = $(filter $(foreach size,$(COVERAGE_SKIP_SIZES),dv/top/chip/tb_$(size).f),$($(1)_FILES))

# top_token_upset needs a flat 32 x 32 chip build of its own, about 1,000 s of
# processor time, and its run hits no point that the other runs miss. It still
# runs in test and test-verilator. Override with an empty list for a full run.
COVERAGE_SKIP_TESTS ?= top_token_upset
COVERAGE_SKIP := $(foreach test,$(VERILATOR_TESTS),$(if $(call coverage_size_skipped,$(test)),$(test))) \
  $(filter $(COVERAGE_SKIP_TESTS),$(VERILATOR_TESTS))
COVERAGE_TESTS := $(filter-out $(COVERAGE_SKIP),$(VERILATOR_TESTS))
COVERAGE_RUNS := $(foreach test,$(COVERAGE_TESTS),$(foreach seed,$($(test)_SEEDS),$(test)/$(seed)))

define coverage_report
dv/coverage/report.py --results $(VERILATOR_RESULTS) \
  --exclusions dv/coverage/exclusions.tsv \
  --known-failing "$(KNOWN_FAILING) $(KNOWN_FAILING_VERILATOR)" \
  --skipped "$(filter $(VERILATOR_SKIP),$(HDL_TESTS)) $(COVERAGE_SKIP)" \
  $(COVERAGE_RUNS)
endef

.PHONY: coverage coverage-report

coverage: test-check-names verilator-skipped $(addprefix verilator-run/,$(COVERAGE_RUNS))
	@$(coverage_report)

# The report alone, over the runs already in the results folder
coverage-report: test-check-names
	@$(coverage_report)
