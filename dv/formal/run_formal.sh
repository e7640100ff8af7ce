#!/usr/bin/env bash
# Run every task of the given SymbiYosys files side by side and judge each one.
# Usage: dv/formal/run_formal.sh BUILD_DIR TIMEOUT_SECONDS FILE.sby...
# FORMAL_JOBS (2 by default) tasks run at a time.
# A task passes only if sby reports PASS. Mode prove counts as proved and
# mode bmc as bounded at the depth of its configuration. A missing tool, an
# error, an undecided result, a run past the limit or a model without an
# assertion fails.
# Tasks named in FORMAL_KNOWN_FAILING (the known issues) that end with a
# counterexample are reported apart and do not fail the run, and a pass of
# one is reported so that the list can be cut.
set -u

build_dir=$1
limit=$2
shift 2
jobs=${FORMAL_JOBS:-2}

for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL   formal  $tool not found"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

if [[ $# -eq 0 ]]; then
  echo "FAIL   formal  no proof found"
  echo "0 passed, 1 failed"
  exit 1
fi

mkdir -p "$build_dir"
build_dir=$(cd "$build_dir" && pwd)

# Sources as the proofs read them
# The SystemVerilog frontend of Yosys has no $onehot0, so the copies of the
# RTL spell it out. Every sby file names its sources from the repository root,
# and sby runs in the copy.
tree=$build_dir/tree
rm -rf "$tree"
mkdir -p "$tree"
cp -r rtl dv "$tree"/
find "$tree/rtl" -name '*.sv' -exec sed -i \
  "s/\\\$onehot0(\([A-Za-z0-9_.]*\))/(((\1) \& ((\1) - 1'b1)) == '0)/g" {} +

# Option of a resolved configuration, such as mode or depth
option() {
  awk -v key="$2" '
    /^\[/ { section = $0; next }
    section == "[options]" && $1 == key { print $2; exit }
  ' "$1"
}

# One task, judged into NAME.result
run_task() {
  local name=$1 file=$2 task=$3
  local dir=$build_dir/$name
  local log=$build_dir/$name.log
  local result=$build_dir/$name.result
  local start=$SECONDS status verdict asserts mode depth seconds
  local task_args=()
  [[ $task != - ]] && task_args=("$task")

  rm -rf "$dir"
  (cd "$tree" && timeout --kill-after=10 "$limit" sby -f -d "$dir" "$file" "${task_args[@]}") \
    > "$log" 2>&1
  status=$?
  seconds=$((SECONDS - start))
  verdict=$(awk '{ print $1; exit }' "$dir/status" 2> /dev/null)

  if [[ $status -eq 124 || $status -eq 137 ]]; then
    echo "FAIL   $name  time-out after $limit s (undecided)  $log" > "$result"
    return
  fi
  if [[ $status -ne 0 || $verdict != PASS ]]; then
    {
      echo "FAIL   $name  ${verdict:-ERROR} (exit $status, $seconds s)  $log"
      grep -E 'failed assertion|ERROR|error:' "$log" | head -n 8 | sed 's/^/       | /'
    } > "$result"
    return
  fi

  asserts=$(grep -c 'FLAVOR "assert"' "$dir/model/design.il" 2> /dev/null)
  if [[ ${asserts:-0} -eq 0 ]]; then
    echo "FAIL   $name  no assertion in the model  $log" > "$result"
    return
  fi

  mode=$(option "$dir/config.sby" mode)
  depth=$(option "$dir/config.sby" depth)
  case $mode in
    prove)
      echo "PASS   $name  proved, $asserts assertions, $seconds s" > "$result"
      ;;
    bmc)
      if [[ -z $depth ]]; then
        echo "FAIL   $name  bounded run without a stated depth  $log" > "$result"
      else
        echo "PASS   $name  bounded, depth $depth, $asserts assertions, $seconds s" > "$result"
      fi
      ;;
    *)
      echo "FAIL   $name  unexpected mode '$mode'  $log" > "$result"
      ;;
  esac
}

names=()
for file in "$@"; do
  proof=$(basename "$file" .sby)
  tasks=$(awk '
    /^\[/ { section = $0; next }
    section == "[tasks]" && NF > 0 && $1 !~ /^#/ { print $1 }
  ' "$file")
  [[ -z $tasks ]] && tasks=-
  for task in $tasks; do
    if [[ $task == - ]]; then
      name=$proof
    else
      name=${proof}_$task
    fi
    rm -f "$build_dir/$name.result"
    names+=("$name")
    while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
      wait -n
    done
    run_task "$name" "$file" "$task" &
  done
done
wait

is_known() {
  local name
  for name in ${FORMAL_KNOWN_FAILING:-}; do
    [[ $name == "$1" ]] && return 0
  done
  return 1
}

passed=0
failed=0
known_runs=()
fixed_runs=()
for name in "${names[@]}"; do
  if [[ ! -f $build_dir/$name.result ]]; then
    echo "FAIL   $name  no result"
    failed=$((failed + 1))
    continue
  fi
  cat "$build_dir/$name.result"
  if grep -q '^PASS' "$build_dir/$name.result"; then
    passed=$((passed + 1))
    is_known "$name" && fixed_runs+=("$name")
  elif is_known "$name" && grep -q '^FAIL   [^ ]*  FAIL ' "$build_dir/$name.result"; then
    known_runs+=("$name")
  else
    failed=$((failed + 1))
  fi
done

if [[ ${#known_runs[@]} -gt 0 ]]; then
  echo "known failing (README known issues): ${known_runs[*]}"
fi
if [[ ${#fixed_runs[@]} -gt 0 ]]; then
  echo "listed as known failing but passed: ${fixed_runs[*]}"
fi
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
