#!/usr/bin/env bash
# Run one Verilator build of a test and judge it.
# Usage: dv/mk/verilator_run.sh RUN_DIR TIMEOUT_SECONDS LABEL BINARY PLUSARGS...
# A failed check does not stop the run (the error limit is raised), so a
# failing test still writes its counters at the end. The run is judged as a
# simulator run is, and any error message in the log also fails it.
set -u

run_dir=$1
limit=$2
label=$3
binary=$4
shift 4

rm -rf "$run_dir"
mkdir -p "$run_dir"
log=$run_dir/run.log
data=$run_dir/coverage.dat
echo "$binary $* +run_dir=$run_dir" > "$run_dir/command"

start=$EPOCHREALTIME
if [[ -x $binary ]]; then
  timeout --kill-after=10 "$limit" "$binary" "$@" +run_dir="$run_dir" \
    +verilator+error+limit+1000 +verilator+coverage+file+"$data" > "$log" 2>&1
  status=$?
else
  echo "no binary: $binary" > "$log"
  status=127
fi
seconds=$(awk -v start="$start" -v end="$EPOCHREALTIME" 'BEGIN { printf "%.1f", end - start }')
times > "$run_dir/times"
cpu=$(awk 'NR == 2 { split($1, user, "m"); split($2, kernel, "m");
  printf "%.1f", 60 * (user[1] + kernel[1]) + user[2] + kernel[2] }' "$run_dir/times")

if [[ $status -eq 124 || $status -eq 137 ]]; then
  verdict="FAIL (time-out after ${limit} s)"
elif [[ $status -ne 0 ]]; then
  verdict="FAIL (exit $status)"
elif grep -q -e '%Error' -e 'TEST FAILED' "$log"; then
  verdict="FAIL (error in log)"
elif ! grep -q 'TEST PASSED' "$log"; then
  verdict="FAIL (no TEST PASSED line)"
else
  verdict=PASS
fi
if [[ ! -s $data ]]; then
  [[ $verdict == PASS ]] && verdict="FAIL (no coverage data)" || verdict="$verdict, no coverage data"
fi

echo "$verdict" > "$run_dir/result"
printf '%-6s %s  %s s, %s s of processor time  %s\n' "${verdict%% *}" "$label" "$seconds" "$cpu" "$log"
if [[ $verdict != PASS ]]; then
  echo "       $verdict"
  grep -m 3 -e '%Error' -e 'TEST FAILED' "$log" | sed 's/^/       | /'
fi
exit 0
