#!/usr/bin/env bash
# Elaborate one top with gatesyn's chip rules; any warning or error fails.
# Usage: tools/elab.sh TOP CLOCK_GATE_MODULE CELL_PORTS FILE_LIST...
set -u -o pipefail

top=$1
gate=$2
cells=$3
shift 3

if ! command -v gatesyn > /dev/null; then
  echo "elab: gatesyn not found" >&2
  exit 1
fi

lists=()
for list in "$@"; do
  lists+=(-f "$list")
done

# The clock gate holds the only latch, so it stays a black box, except where it
# is the top itself and its synthesis view (the ICG cell) is read instead.
blackbox=(--blackbox "$gate")
if [[ $top == "$gate" ]]; then
  blackbox=()
fi

output=$(gatesyn lint --top "$top" --rules chip --no-latches "${blackbox[@]}" \
  --ours "$cells" --empty-blackboxes "${lists[@]}" 2>&1)
status=$?
findings=$(grep -E '^(Warning|ERROR|Error)' <<< "$output")

if [[ $status -ne 0 || -n $findings ]]; then
  echo "$output"
  echo "elab $top: FAILED (exit $status)"
  exit 1
fi
echo "elab $top: clean"
