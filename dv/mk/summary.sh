#!/usr/bin/env bash
# Count the results of the listed runs and print the closing line.
# Usage: dv/mk/summary.sh RESULT_ROOT RUN...
# A run without a result file (it never ran) counts as failed. Runs of the
# tests named in KNOWN_FAILING (the known-issues list) are counted apart:
# their failures are reported but do not fail the summary, and a pass of one
# is reported so that the list can be cut.
set -u

root=$1
shift
passed=0
failed=0
known=0
known_runs=()
fixed_runs=()

is_known() {
  local test=${1%/*}
  for name in ${KNOWN_FAILING:-}; do
    [[ $name == "$test" ]] && return 0
  done
  return 1
}

for run in "$@"; do
  if [[ -f $root/$run/result ]] && [[ $(< "$root/$run/result") == PASS ]]; then
    passed=$((passed + 1))
    is_known "$run" && fixed_runs+=("$run")
  elif is_known "$run"; then
    known=$((known + 1))
    known_runs+=("$run")
  else
    failed=$((failed + 1))
    [[ -f $root/$run/result ]] || echo "FAIL   $run  (no result)"
  fi
done

if [[ $((passed + failed + known)) -eq 0 ]]; then
  echo "no test selected"
  failed=1
fi

if [[ $known -gt 0 ]]; then
  echo "known failing (README known issues): ${known_runs[*]}"
fi
if [[ ${#fixed_runs[@]} -gt 0 ]]; then
  echo "listed as known failing but passed: ${fixed_runs[*]}"
fi
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
