#!/usr/bin/env bash
# Check that the formal runner fails an undecided proof and a timed-out one,
# even when the task is listed as known failing.
# Usage: dv/formal/check_runner.sh BUILD_DIR
set -u

build_dir=$1
rm -rf "$build_dir"
mkdir -p "$build_dir"
build_dir=$(cd "$build_dir" && pwd)
cp -r rtl dv "$build_dir"/
cd "$build_dir" || exit 1

# Three tasks that must not pass
# merge_rx at the shipped depth by one-step induction passes its basecase and
# fails its induction. The readback queue proof takes about 35 s with yices
# (its own engine, bitwuzla, takes about 10 s), so with yices it meets both
# the runner's 20 s limit and, in the second copy, a 2 s limit of sby's own.
# All three copies run with yices, as these checks were set up.
sed -E '/^depth(4|8)(:|$)/d; s/^depth 2$/depth 1/; s/^depth16: smtbmc bitwuzla$/depth16: smtbmc yices/' \
  dv/formal/merge_rx/merge_rx.sby > dv/formal/merge_rx/undecided.sby
sed 's/^smtbmc bitwuzla$/smtbmc yices/' dv/formal/readback_queue/readback_queue.sby \
  > dv/formal/readback_queue/runner_limit.sby
sed 's/^depth 2$/depth 2\ntimeout 2/' dv/formal/readback_queue/runner_limit.sby \
  > dv/formal/readback_queue/own_limit.sby
names="undecided_depth16 runner_limit_depth16 own_limit_depth16"

FORMAL_JOBS=2 FORMAL_KNOWN_FAILING="$names" dv/formal/run_formal.sh formal 20 \
  dv/formal/merge_rx/undecided.sby dv/formal/readback_queue/runner_limit.sby \
  dv/formal/readback_queue/own_limit.sby > runner.log 2>&1
status=$?
cat runner.log

failed=0
if [[ $status -eq 0 ]]; then
  echo "FAIL   runner check: the runner passed"
  failed=1
fi
declare -A expected=(
  [undecided_depth16]="UNKNOWN"
  [runner_limit_depth16]="time-out after 20 s"
  [own_limit_depth16]="TIMEOUT"
)
for name in $names; do
  if ! grep -q "^FAIL   $name  ${expected[$name]}" runner.log; then
    echo "FAIL   runner check: $name not failed as ${expected[$name]}"
    failed=1
  fi
done
if ! grep -q '^0 passed, 3 failed$' runner.log; then
  echo "FAIL   runner check: wrong summary"
  failed=1
fi
[[ $failed -eq 0 ]] && echo "PASS   runner check: undecided and timed-out tasks fail"
exit $failed
