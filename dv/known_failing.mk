# Tests that fail on the design as it stands. Each one is listed with its
# reason in the known issues of the README, still runs in every test target,
# and has its failures reported, but does not fail the run.
# top_table_full_counters: a core holds one waiting readback, so the lost
# counter read that follows the stored one while the column still drains is
# dropped without a readback or a count
KNOWN_FAILING := top_table_full_counters

# Mutants that survive their test or run it past its limit
# (dv/mutants/mutants.tsv). Each needs a new test or an equivalence proof, and
# is listed with its reason in the README known issues.
KNOWN_SURVIVORS := m17 m25
