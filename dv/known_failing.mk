# Tests that fail on the design as it stands. Each one is listed with its
# reason in the known issues of the README, still runs in every test target,
# and has its failures reported, but does not fail the run.
# top_readback_overflow, top_register_readback: the model orders readbacks by
# delivery, the chip by the pull at which each lane chose its next frame. In
# top_register_readback two lanes take readback frames in one crossing since
# service frames count from each lane's last service frame.
# top_resync_full_table: a column resync with all 32 tags closed restarts the
# column as if none had closed, so the held events time out on that column
# top_token_upset: after a lost token and the resync that follows, the column
# keeps timing out on every event and the upset core fails its token assertion
# top_matrix_read_same_core: a second pixel or core counter read of a core,
# issued while its first is unanswered, is never answered and not counted
# top_table_full_counters: a core holds one waiting readback, so the lost
# counter read that follows the stored one while the column still drains is
# dropped without a readback or a count
# top_latency_limits: the model applies the last latency or window write to
# every trigger, because a settle's apply bounds are set only at the end of the run
KNOWN_FAILING := top_readback_overflow top_register_readback \
  top_resync_full_table top_token_upset top_matrix_read_same_core \
  top_table_full_counters top_latency_limits

# Known failing under Verilator only (test-verilator and coverage).
# top_register_readback: the readback order of top_readback_overflow again,
# reached because Verilator draws another random pacing of the lanes
KNOWN_FAILING_VERILATOR := top_register_readback

# Mutants that survive their test or run it past its limit
# (dv/mutants/mutants.tsv). Each needs a new test or an equivalence proof, and
# is listed with its reason in the README known issues.
KNOWN_SURVIVORS := m25
