#!/usr/bin/env bash
# Print the logs of the CI stages in order, with the test stage last.
# Usage: dv/mk/ci_report.sh LOG_DIR STAGE...
# A stage fails on a nonzero exit and also when it left no status or log.
set -u

logs=$1
shift
table=()
failed=()
last=

for stage in "$@"; do
  if [[ $stage == test ]]; then
    last=test
    continue
  fi
  echo "== $stage"
  cat "$logs/$stage.log" 2> /dev/null || echo "no log"
done

# Stage table
for stage in "$@"; do
  status=
  seconds=-
  cpu=-
  read -r status seconds cpu < "$logs/$stage.status" 2> /dev/null
  if [[ $status == 0 && -f $logs/$stage.log ]]; then
    verdict=passed
  else
    verdict="FAILED (exit ${status:-none})"
    failed+=("$stage")
  fi
  table+=("$(printf '%-9s %-18s %6s s wall %7s s processor' "$stage" "$verdict" "$seconds" "$cpu")")
done
echo "== stages"
printf '%s\n' "${table[@]}"
if [[ ${#failed[@]} -gt 0 ]]; then
  echo "ci failed in: ${failed[*]}"
else
  echo "ci: every stage passed"
fi

if [[ -n $last ]]; then
  echo "== test"
  cat "$logs/test.log" 2> /dev/null || echo "no log"
fi
[[ ${#failed[@]} -eq 0 ]]
