#!/usr/bin/env bash
# Count the results of the listed runs and print the closing line.
# Usage: dv/mk/summary.sh RESULT_ROOT RUN...
# A run without a result file (it never ran) counts as failed.
set -u

root=$1
shift
passed=0
failed=0

for run in "$@"; do
  if [[ -f $root/$run/result ]] && [[ $(< "$root/$run/result") == PASS ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    [[ -f $root/$run/result ]] || echo "FAIL   $run  (no result)"
  fi
done

if [[ $((passed + failed)) -eq 0 ]]; then
  echo "no test selected"
  failed=1
fi

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
