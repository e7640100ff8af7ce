# Tests that fail on the design as it stands. Each one is listed with its
# reason in the known issues of the README, still runs in every test target,
# and has its failures reported, but does not fail the run.
KNOWN_FAILING :=

# Known failing under Verilator only (test-verilator and coverage)
KNOWN_FAILING_VERILATOR :=

# Formal tasks that end with a counterexample on the design as it stands
KNOWN_FAILING_FORMAL :=

# Mutants that survive their test or run it past its limit
# (dv/mutants/mutants.tsv). Each needs a new test or an equivalence proof, and
# is listed with its reason in the README known issues.
KNOWN_SURVIVORS :=
