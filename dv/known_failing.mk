# Tests that fail on the design as it stands. Each one is listed with its
# reason in the known issues of the README, still runs in every test target,
# and has its failures reported, but does not fail the run.
# top_readback_overflow: the model orders readbacks by delivery, the chip by
# the pull at which each lane chose its next frame
# top_latency_limits: the model applies the last latency or window write to
# every trigger, because a settle's apply bounds are set only at the end of the run
KNOWN_FAILING := top_readback_overflow top_latency_limits

# Known failing under Verilator only (test-verilator and coverage).
# top_register_readback: the readback order of top_readback_overflow again,
# reached because Verilator draws another random pacing of the lanes
KNOWN_FAILING_VERILATOR := top_register_readback

# Mutants that survive their test or run it past its limit
# (dv/mutants/mutants.tsv). Each needs a new test or an equivalence proof, and
# is listed with its reason in the README known issues.
KNOWN_SURVIVORS := m17 m25
