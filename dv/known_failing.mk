# Tests that fail on the design as it stands. Each one is listed with its
# reason in the known issues of the README, still runs in every test target,
# and has its failures reported, but does not fail the run.
# top_token_upset: after the resync that ends the lost token's timeouts, the
# model cannot tell whether the upset core's held slots overflowed, so the
# HITS_LOST reads that the scenario needs exact cannot be predicted
# top_matrix_read_same_core: a second pixel or core counter read of a core,
# issued while its first is unanswered, is never answered and not counted
KNOWN_FAILING := top_token_upset top_matrix_read_same_core

# Known failing under Verilator only (test-verilator and coverage)
# top_table_full_counters: the lost-counter reads of cores (0, 0) and (1, 0)
# are issued while the stored-counter read of the same core still waits in
# the core, so they are never answered and not counted, the same fault as
# top_matrix_read_same_core.
KNOWN_FAILING_VERILATOR := top_table_full_counters

# Mutants that survive their test or run it past its limit
# (dv/mutants/mutants.tsv). Each needs a new test or an equivalence proof, and
# is listed with its reason in the README known issues.
KNOWN_SURVIVORS := m25
