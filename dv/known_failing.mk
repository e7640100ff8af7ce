# Tests that fail on the design as it stands. Each one is listed with its
# reason in the known issues of the README, still runs in every test target,
# and has its failures reported, but does not fail the run.
# top_readback_overflow, top_register_readback: the model orders readbacks by
# delivery, the chip by the pull at which each lane chose its next frame. In
# top_register_readback two lanes take readback frames in one crossing since
# service frames count from each lane's last service frame.
KNOWN_FAILING := top_readback_overflow top_register_readback

# Mutants that survive their test or run it past its limit
# (dv/mutants/mutants.tsv). Each needs a new test or an equivalence proof, and
# is listed with its reason in the README known issues.
KNOWN_SURVIVORS := m25
