#!/usr/bin/env bash
# Elaborate one top with gatesyn's chip rules; any warning or error fails.
# Usage: tools/elab.sh TOP GATE_CELL CELL_PORTS FILE_LIST...
# ELAB_PARAMS holds parameter overrides (NAME=VALUE ...). With ELAB_RACE_LIMIT=1
# a race search that runs out of work (SV-291) is reported but not refused;
# every other finding still fails.
# The design is read as synthesis reads it, so nd_clock_gate instantiates the
# ICG cell, which gatesyn treats as a clock gate (--gate). The clock gates are
# the only latches the design may hold: every latch that gatesyn lists must be
# the enable latch of one of them.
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

work=$(mktemp -d "${TMPDIR:-/tmp}/elab.XXXXXX")
trap 'rm -rf "$work"' EXIT

params=()
for param in ${ELAB_PARAMS:-}; do
  params+=(-G "$param")
done

output=$(gatesyn lint --top "$top" "${params[@]}" --rules chip --gate "$gate" --ours "$cells" \
  --empty-blackboxes --lists "$work/" "${lists[@]}" 2>&1)
status=$?
findings=$(grep -E '^(Warning|ERROR|Error)' <<< "$output")
race_limit=""
if [[ ${ELAB_RACE_LIMIT:-0} == 1 ]] && grep -q 'SV-291' <<< "$findings"; then
  race_limit="; the race search ran out of work (SV-291) and is incomplete at this size"
  findings=$(grep -v 'SV-291' <<< "$findings")
fi

if [[ ! -f $work/latch.txt ]]; then
  echo "$output"
  echo "elab $top: FAILED (no latch list written)"
  exit 1
fi
unintended=$(grep -v -E '\.u_icg\.open$' "$work/latch.txt" | grep -v '^$')

if [[ $status -ne 0 || -n $findings || -n $unintended ]]; then
  echo "$output"
  [[ -n $unintended ]] && echo "unintended latches:" && echo "$unintended"
  echo "elab $top: FAILED (exit $status)"
  exit 1
fi
echo "elab $top ${ELAB_PARAMS:-}: clean, $(grep -c . "$work/gates.txt") clock gates and no other latch$race_limit"
