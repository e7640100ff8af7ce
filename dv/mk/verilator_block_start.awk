# Start of a Verilator hierarchical block, edited in its generated wrapper

# The wrapper evaluates the block from its combinational update, which at time
# 0 runs before the parent has passed on any clock or reset. The block would
# then run once on its own random clock and reset ports, and a gated clock
# rising with reset seemingly released would clock its registers and
# assertions from the random start state. We skip those evaluations until the
# first clocked update, so the block starts from the values that the
# testbench drives, as it does in a flat build.

/^ *long long m_seqnum;/ {
  print
  print "    bool m_inputs_set = false;"
  members++
  next
}

/_protectlib_combo_update\(/ { section = "combo" }
/_protectlib_seq_update\(/ { section = "seq" }
/_protectlib_(combo_ignore|final)\(/ { section = "" }

/^ *handlep__V->eval\(\);/ {
  if (section == "combo") {
    sub(/handlep__V->eval\(\);/, "if (handlep__V->m_inputs_set) handlep__V->eval();")
    combo++
  } else if (section == "seq") {
    indent = $0
    sub(/[^ ].*/, "", indent)
    print indent "handlep__V->m_inputs_set = true;"
    seq++
  }
}

{ print }

# Anything else means the wrapper has changed, and the edit must be redone
END {
  if (members != 1 || combo != 1 || seq != 1) {
    printf "block wrapper not as expected: %d members, %d combinational and %d clocked updates\n", \
      members, combo, seq > "/dev/stderr"
    exit 1
  }
}
