# Naiad-ROC build and check targets.
#
# Every file list (*.f) names its paths from the repository root and is passed
# with -f, so every tool runs with the root as its working folder. Make always
# runs from here. Unit lists hold only their own files, and the top list or a
# testbench list gathers rtl/pkg.f, rtl/common.f and the unit lists with -f,
# so no file is read twice.
#
# LINT_TOPS and LINT_FILES name the shipped builds that lint and elab check.

SHELL := bash
.DEFAULT_GOAL := help

BUILD_DIR ?= build
# The full-size chip test and the Verilator lint of the full design take the
# most memory, so the test takes this lock alone and the lints share it, and
# they never run side by side
HEAVY_LOCK = $(BUILD_DIR)/heavy.lock
NPROC := $(shell nproc 2> /dev/null || echo 2)

include tools/tools.mk

# Lint and elaboration tops with their file lists. The shipped build is
# nd_top at its full 384 x 400 size, which slang and synthesis read whole.
# Verilator runs out of memory on the full matrix (killed in 24 GiB), so it
# lints nd_top at 48 x 48 pixels and a full-height column (48 cores) apart,
# which together hold every module at its shipped parameters but the matrix's
# column count.
LINT_TOPS ?= nd_top
LINT_FILES ?= rtl/nd_top.f
ELAB_TOPS ?= $(LINT_TOPS)
# The race search of elaboration runs out of work above about 48 x 48 pixels
# since every core group and column foot holds its own hop and pad registers,
# and every release register clears the next, so nd_top is also read at
# 48 x 48, where every rule completes, and the full-size reading reports the
# incomplete race search instead of failing. At 64 x 64 the search completed
# until the release registers were chained.
ELAB_REDUCED_PARAMS := ROWS=48 COLS=48
VERILATOR_LINT_TOPS ?= nd_top nd_column
VERILATOR_ARGS_nd_top := -GROWS=48 -GCOLS=48
# The column is linted without Verilator's data-flow optimizer, which only
# rewrites the model and took about two fifths of the column's lint time.
# Without it Verilator reports every combinational chain that the optimizer
# would have split, so the column's check is stricter. The chip keeps the
# optimizer, because it splits the lane framer's rotation chain, which
# Verilator would otherwise report as UNOPTFLAT.
VERILATOR_ARGS_nd_column := -fno-dfg
VERILATOR_WAIVERS := rtl/lint/verilator.vlt
SLANG_WAIVERS := rtl/lint/slang.f

# Protocol models
MODELS := $(sort $(wildcard dv/protocol/*.m))
MODEL_TIMEOUT ?= 300

include dv/mk/test.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk
include dv/coverage/coverage.mk
include tools/synth.mk
include dv/netlist/netlist.mk
include tools/pnr.mk
include dv/targets/targets.mk

.PHONY: help ci lint elab model format tool-versions clean

help:
	@echo "make ci              every stage that CI runs, side by side (give -j)"
	@echo "make lint            Verilator -Wall and slang on every lint top, and the format check"
	@echo "make elab            synthesis elaboration with the chip rules"
	@echo "make test [T=NAME]   every registered test (or one) in the simulator"
	@echo "make test-verilator  the same tests built with Verilator"
	@echo "make test-list       the registered tests"
	@echo "make formal          the SymbiYosys proofs"
	@echo "make mutants         the mutation test"
	@echo "make coverage        the test-verilator runs, then line, branch and cover coverage"
	@echo "make model           the protocol models with Rumur"
	@echo "make netlist-test    TMR and chip tests on synthesized netlists"
	@echo "make equiv           block netlists proved equal to their RTL"
	@echo "make synth           hierarchical synthesis and timing of the full-size chip"
	@echo "make targets [TR=..] the requirement target runs on the full matrix"
	@echo "make format          Verible formatting of rtl/ and dv/"

# CI stages
# Every stage is a sub-make of its own, and all of them share the job slots of
# this one. A stage logs to a file rather than the terminal, and a failed stage does not stop the others,
# nor does a failed check stop the rest of its stage (-k). The logs are
# printed in CI_STAGES order once all stages have ended, so the test summary
# is still the last line.
#
# A stage's make runs its first job on the job slot that its stage holds, so
# with fewer slots than stages each running stage runs one job at a time, and
# only the last stages get more. CI_START_ORDER therefore starts the test
# stage, runs the short stages beside it, and leaves coverage, whose builds
# and runs spread over free slots, to share the end with the test stage.
#
# The mutants run inside the test stage's make, because each mutant baseline
# is a run of make test. make runs such a run once for both, and the
# mutants' report still gets a log and status of its own (ci-mutants).
CI_STAGES := lint elab formal mutants coverage test
CI_START_ORDER := test lint elab formal coverage
CI_LOGS := $(BUILD_DIR)/ci
CI_STAGE_TARGETS := $(addprefix ci-stage/,$(CI_START_ORDER))
.PHONY: $(CI_STAGE_TARGETS) ci-mutants

# Stage options and first jobs
# Formal runs its tasks one at a time here, because its own pool would run
# two processes on the one job slot that the stage holds. The chip builds and
# the longest unit builds are named ahead of the coverage stage, so that make
# starts them first.
CI_ARGS_formal := FORMAL_JOBS=1
CI_COVERAGE_FIRST_TESTS := $(filter $(COVERAGE_TESTS),matrix_sums matrix core)
CI_COVERAGE_FIRST_BUILDS := $(foreach test,$(CI_COVERAGE_FIRST_TESTS),$(call verilator_build,$(test))) \
  $(sort $(foreach test,$(filter top_%,$(COVERAGE_TESTS)),$(call verilator_build,$(test))))
CI_ARGS_coverage := $(addprefix verilator-build/,$(CI_COVERAGE_FIRST_BUILDS))
CI_ARGS_test := ci-mutants
CI_HOSTED_test := mutants

ci: $(CI_STAGE_TARGETS)
	@dv/mk/ci_report.sh $(CI_LOGS) $(CI_STAGES)

# A stage's processor time leaves out that of the stages it hosts
$(CI_STAGE_TARGETS): ci-stage/%:
	@mkdir -p $(CI_LOGS)
	@rm -f $(CI_LOGS)/$*.status $(addsuffix .status,$(addprefix $(CI_LOGS)/,$(CI_HOSTED_$*)))
	@start=$$EPOCHSECONDS; \
	$(MAKE) -k --no-print-directory $(CI_ARGS_$*) $* > $(CI_LOGS)/$*.log 2>&1; \
	status=$$?; \
	times > $(CI_LOGS)/$*.times; \
	cpu=$$(awk 'NR == 2 { split($$1, user, "m"); split($$2, kernel, "m"); \
	  printf "%.0f", 60 * (user[1] + kernel[1]) + user[2] + kernel[2] }' $(CI_LOGS)/$*.times); \
	for hosted in $(CI_HOSTED_$*); do \
	  read -r _ _ hosted_cpu < $(CI_LOGS)/$$hosted.status 2> /dev/null && cpu=$$((cpu - hosted_cpu)); \
	done; \
	echo "$$status $$((EPOCHSECONDS - start)) $$cpu" > $(CI_LOGS)/$*.status; \
	echo "ci: $* ended after $$((EPOCHSECONDS - start)) s, exit $$status"

# Mutants in the test stage, timed from the start of the first mutant to
# their report
ci-mutants: $(addprefix mutant-run/,$(MUTANT_RUNS))
	@mkdir -p $(CI_LOGS)
	@$(mutant_report) > $(CI_LOGS)/mutants.log 2>&1; \
	status=$$?; \
	started=$$(cat $(MUTANT_BUILD)/first-mutant 2> /dev/null || echo $$EPOCHSECONDS); \
	cpu=$$(cat $(MUTANT_BUILD)/*/cpu 2> /dev/null | awk '{ sum += $$1 } END { printf "%.0f", sum }'); \
	echo "$$status $$((EPOCHSECONDS - started)) $$cpu" > $(CI_LOGS)/mutants.status

# Lint
LINT_VERILATOR_TARGETS := $(addprefix lint-verilator/,$(VERILATOR_LINT_TOPS))
LINT_SLANG_TARGETS := $(addprefix lint-slang/,$(LINT_TOPS))
.PHONY: $(LINT_VERILATOR_TARGETS) $(LINT_SLANG_TARGETS)

lint: $(LINT_VERILATOR_TARGETS) $(LINT_SLANG_TARGETS) lint-format
	@echo "lint: $(words $(LINT_TOPS)) tops clean"

$(LINT_VERILATOR_TARGETS): lint-verilator/%:
	@mkdir -p $(BUILD_DIR)
	@flock -s $(HEAVY_LOCK) verilator --lint-only --quiet -Wall $(VERILATOR_WAIVERS) $(addprefix -f ,$(LINT_FILES)) $(VERILATOR_ARGS_$*) --top-module $*
	@echo "verilator lint $*: clean"

$(LINT_SLANG_TARGETS): lint-slang/%:
	@slang --quiet -Wextra -Werror -f $(SLANG_WAIVERS) $(addprefix -f ,$(LINT_FILES)) --top $*
	@echo "slang lint $*: clean"

# Synthesis elaboration
ELAB_TARGETS := $(addprefix elab/,$(ELAB_TOPS))
.PHONY: $(ELAB_TARGETS)

elab: $(ELAB_TARGETS)
	@echo "elab: $(words $(ELAB_TOPS)) tops clean"

elab: elab-reduced/nd_top

$(ELAB_TARGETS): elab/%:
	@ELAB_RACE_LIMIT=1 $(call synth_elab_command,$*,$(LINT_FILES))

.PHONY: elab-reduced/nd_top
elab-reduced/nd_top:
	@ELAB_PARAMS="$(ELAB_REDUCED_PARAMS)" $(call synth_elab_command,nd_top,$(LINT_FILES))

# Protocol models
model:
	@dv/mk/run_models.sh $(BUILD_DIR)/model $(MODEL_TIMEOUT) $(MODELS)

# Formatting
FORMAT_FILES := $(sort $(shell find rtl dv -name '*.sv' -o -name '*.svh'))
.PHONY: lint-format

format:
	@verible-verilog-format --inplace $(FORMAT_FILES)

lint-format:
	@dv/mk/format_check.sh $(FORMAT_FILES)

tool-versions:
	@$(SIM_VERSION)
	@$(SYNTH_VERSION)
	@$(PNR_VERSION)
	@$(EQUIV_VERSION)
	@verilator --version
	@slang --version
	@verible-verilog-format --version | head -n 1

clean:
	rm -rf $(BUILD_DIR)
