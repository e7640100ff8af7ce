#!/usr/bin/env bash
# Run one simulation under a wall-clock limit and judge it.
# Usage: dv/mk/run_one.sh RUN_DIR TIMEOUT_SECONDS LABEL -- COMMAND...
# A run passes only if the command exits 0 and its log holds "TEST PASSED".
set -u

run_dir=$1
limit=$2
label=$3
shift 3
[[ ${1:-} == "--" ]] && shift

rm -rf "$run_dir"
mkdir -p "$run_dir"
log=$run_dir/run.log
echo "$*" > "$run_dir/command"

start=$EPOCHREALTIME
timeout --kill-after=10 "$limit" "$@" > "$log" 2>&1
status=$?
seconds=$(awk -v start="$start" -v end="$EPOCHREALTIME" 'BEGIN { printf "%.1f", end - start }')
times > "$run_dir/times"
cpu=$(awk 'NR == 2 { split($1, user, "m"); split($2, kernel, "m");
  printf "%.1f", 60 * (user[1] + kernel[1]) + user[2] + kernel[2] }' "$run_dir/times")

if [[ $status -eq 0 ]] && grep -q 'TEST PASSED' "$log" && ! grep -q 'TEST FAILED' "$log"; then
  verdict=PASS
elif [[ $status -eq 124 ]] || { [[ $status -eq 137 ]] && awk -v s="$seconds" -v l="$limit" 'BEGIN { exit !(s >= l) }'; }; then
  verdict="FAIL (time-out after ${limit} s)"
elif [[ $status -eq 137 ]]; then
  # Killed before its limit, by the out-of-memory killer or by hand
  verdict="FAIL (killed after ${seconds} s)"
elif [[ $status -ne 0 ]]; then
  verdict="FAIL (exit $status)"
else
  verdict="FAIL (no TEST PASSED line)"
fi

printf '%.0f\n' "$seconds" > "$run_dir/seconds"
echo "$verdict" > "$run_dir/result"
printf '%-6s %s  %s s, %s s of processor time  %s\n' "${verdict%% *}" "$label" "$seconds" "$cpu" "$log"
if [[ $verdict != PASS ]]; then
  echo "       $verdict"
  tail -n 15 "$log" | sed 's/^/       | /'
fi
exit 0
