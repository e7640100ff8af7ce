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

# Longest jobs by processor time, from the times files that the runs and
# builds leave beside their logs
build=$(dirname "$logs")
echo "== longest jobs (processor s, job)"
# (the Verilator builds are build/NAME under the Verilator results)
for file in "$build"/sim/*/*/times "$build"/verilator/*/*/times "$build"/mutants/*/cpu; do
  [[ -f $file ]] || continue
  job=${file#"$build"/}
  job=${job%/*}
  if [[ $file == */cpu ]]; then
    cat "$file"
  else
    awk 'NR == 2 { split($1, user, "m"); split($2, kernel, "m");
      printf "%.1f\n", 60 * (user[1] + kernel[1]) + user[2] + kernel[2] }' "$file"
  fi | awk -v job="$job" '{ printf "%8.0f %s\n", $1, job }'
done | sort -rn | head -n 12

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
