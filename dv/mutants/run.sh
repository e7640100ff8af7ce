#!/usr/bin/env bash
# Run the mutants of dv/mutants/mutants.tsv, each on its own copy of the RTL.
# Usage: dv/mutants/run.sh BUILD_DIR [JOBS] [ID...]
#        dv/mutants/run.sh --step setup|baseline|mutant|report BUILD_DIR [NAME...]
# Without IDs it runs every row marked ci=yes. Run it from the repository root.
# The steps let make schedule the baselines and mutants as jobs of its own:
# baseline takes a test and the run folders of its seeds in make test, mutant
# an ID, and report the IDs of the run.
set -u

step=
if [[ ${1:-} == --step ]]; then
  step=${2:-}
  shift 2
fi

if [[ $# -lt 1 ]]; then
  echo "usage: $0 BUILD_DIR [JOBS] [ID...]"
  echo "0 passed, 1 failed"
  exit 1
fi

root=$PWD
table=dv/mutants/mutants.tsv
build=$(realpath -m "$1")
if [[ -n $step ]]; then
  jobs=
  shift
else
  jobs=${2:-$(nproc 2> /dev/null || echo 2)}
  shift $(($# >= 2 ? 2 : 1))
fi
selected=("$@")
[[ $step == baseline || $step == mutant ]] && selected=()

# A mutant seed may run this many times as long as the longest seed on the
# unchanged RTL, and never under the floor, before it counts as a time-out.
time_factor=${MUTANT_TIME_FACTOR:-10}
time_floor=${MUTANT_TIME_FLOOR:-60}

fail_setup() {
  echo "mutants: $1"
  echo "0 passed, 1 failed"
  exit 1
}

[[ -f $table ]] || fail_setup "no table $table"
[[ -f Makefile && -d rtl ]] || fail_setup "run from the repository root"
command -v slang > /dev/null || fail_setup "slang is not on PATH, so a mutant that does not build cannot be told apart"

# Table rows, tab separated, without comments and the column header
mapfile -t rows < <(grep -v -e '^#' -e '^id	' -e '^$' "$table")
[[ ${#rows[@]} -gt 0 ]] || fail_setup "the table has no rows"

declare -A row_of
declare -a order
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id file line old new operator class test ci survivor <<< "$row"
  if [[ -z $test || -z $ci ]]; then
    fail_setup "row does not parse: $row"
  fi
  row_of[$id]=$row
  order+=("$id")
done

waived_rows=$(awk -F'\t' '!/^#/ && $1 != "id" && $10 ~ /^waived: /' "$table" | wc -l)
[[ $waived_rows -le 2 ]] || fail_setup "$waived_rows rows are waived, and at most two may be"
odd_rows=$(awk -F'\t' '!/^#/ && $1 != "id" && NF >= 10 && $10 != "" && $10 !~ /^(waived|equivalent): /' "$table" | cut -f1)
[[ -z $odd_rows ]] || fail_setup "survivor of $odd_rows is neither equivalent: nor waived:"

if [[ ${#selected[@]} -eq 0 ]]; then
  for id in "${order[@]}"; do
    IFS=$'\t' read -r _ _ _ _ _ _ _ _ ci _ <<< "${row_of[$id]}"
    [[ $ci == yes ]] && selected+=("$id")
  done
fi
for id in "${selected[@]}"; do
  [[ -n ${row_of[$id]:-} ]] || fail_setup "no row $id"
done
[[ ${#selected[@]} -gt 0 ]] || fail_setup "no row is marked ci=yes"

# DPI libraries of the unchanged tree, which make test has built already
dpi_build=${MUTANT_DPI_BUILD:+$(realpath -m "$MUTANT_DPI_BUILD")}

# Copy of the repository with its own rtl/ and links to everything else
make_copy() {
  local copy=$1
  mkdir -p "$copy"
  cp -a "$root/rtl" "$copy/rtl"
  local entry name
  for entry in "$root"/*; do
    name=${entry##*/}
    [[ $name == rtl || $name == build ]] && continue
    ln -s "$entry" "$copy/$name"
  done

  # A library is built from C sources alone, never from the RTL, so the copy
  # takes the built ones with their times and make leaves them as they are
  if [[ -n $dpi_build ]] && compgen -G "$dpi_build/*.so" > /dev/null; then
    mkdir -p "$copy/build/dpi"
    cp -p "$dpi_build"/*.so "$copy/build/dpi/"
  fi
}

# Top, file list and seeds of a registered test
test_info() {
  make --no-print-directory -s -f Makefile -f dv/mutants/mutants.mk mutant-info T="$1"
}

# Build check of the changed module alone with an open elaborator, which reads
# the whole RTL at its default parameters, then the test seed by seed.
# Writes status and detail into the run folder.
run_copy() {
  local copy=$1 test=$2 limit=$3 module=${4:-}
  local top files seeds
  read -r top files seeds < <(cd "$copy" && test_info "$test")
  if [[ -z ${top:-} || -z ${files:-} ]]; then
    echo "no-test" > "$copy/status"
    echo "test $test is not registered" > "$copy/detail"
    return
  fi
  if [[ -n $module ]] && ! (cd "$copy" && slang --quiet -f rtl/nd_top.f --top "$module") > "$copy/build.log" 2>&1; then
    if (cd "$root" && slang --quiet -f rtl/nd_top.f --top "$module") > /dev/null 2>&1; then
      echo "no-build" > "$copy/status"
      grep -m1 -i 'error' "$copy/build.log" > "$copy/detail"
    else
      echo "no-check" > "$copy/status"
      echo "$module does not elaborate on the unchanged RTL either" > "$copy/detail"
    fi
    return
  fi

  # Seeds one at a time, stopping at the first kill
  local seed result killed="" unclear="" timed_out="" missing="" passed=0 total=0
  local started seconds longest=0
  for seed in $seeds; do
    total=$((total + 1))
    started=$EPOCHREALTIME
    (cd "$copy" && make --no-print-directory "sim-run/$test/$seed" BUILD_DIR="$copy/build" \
      "${test}_TIMEOUT=$limit") >> "$copy/test.log" 2>&1
    seconds=$(awk -v start="$started" -v end="$EPOCHREALTIME" 'BEGIN { printf "%.0f", end - start }')
    [[ $seconds -gt $longest ]] && longest=$seconds
    result=$(cat "$copy/build/sim/$test/$seed/result" 2> /dev/null || echo "FAIL (no result)")
    case $result in
      PASS) passed=$((passed + 1)) ;;
      *time-out*)
        # Only a check that ends the run kills, so a run cut off at the
        # wall-clock limit leaves the mutant alive, whatever it printed first
        timed_out+="seed $seed, "
        ;;
      "FAIL (no result)") missing+="seed $seed, " ;;
      *)
        # A kill needs the testbench to have run and reported the failure
        if grep -q -e 'TEST FAILED' -e ': assertion ' -e 'watchdog' "$copy/build/sim/$test/$seed/run.log"; then
          killed="seed $seed ${result#FAIL }"
          break
        fi
        unclear+="seed $seed ${result#FAIL }, "
        ;;
    esac
  done
  echo "$longest" > "$copy/seconds"

  if [[ -n $killed ]]; then
    echo "killed" > "$copy/status"
    echo "$killed" > "$copy/detail"
  elif [[ -n $missing ]]; then
    echo "no-result" > "$copy/status"
    echo "${missing%, } left no result; see $copy/test.log" > "$copy/detail"
  elif [[ -n $unclear ]]; then
    echo "unclear" > "$copy/status"
    echo "${unclear%, } with no failure report from the testbench; see $copy/test.log" > "$copy/detail"
  elif [[ -n $timed_out ]]; then
    echo "time-out" > "$copy/status"
    echo "${timed_out%, } cut off at the $limit s limit" > "$copy/detail"
  elif [[ $passed -eq $total && $total -gt 0 ]]; then
    echo "survived" > "$copy/status"
    echo "$total seeds passed" > "$copy/detail"
  else
    echo "no-result" > "$copy/status"
    echo "no seeds ran" > "$copy/detail"
  fi
}

# Unchanged RTL first: every test must pass there, and its time sets the limit
run_baseline() {
  local test=$1
  local copy=$build/baseline/$test
  make_copy "$copy"
  run_copy "$copy" "$test" "${MUTANT_BASELINE_TIMEOUT:-1800}"
}

run_mutant() {
  local id=$1
  local copy=$build/$id
  local file line old new operator class test ci survivor
  IFS=$'\t' read -r _ file line old new operator class test ci survivor <<< "${row_of[$id]}"
  make_copy "$copy"

  # The line must read as in the table. Edits above it only move it, so a
  # text found exactly once elsewhere in the file is taken there instead.
  local found stripped matches
  found=$(sed -n "${line}p" "$copy/$file" 2> /dev/null)
  stripped=${found#"${found%%[![:space:]]*}"}
  if [[ -z $found || $stripped != "$old" ]]; then
    matches=$(MUTANT_OLD=$old awk '{ text = $0; sub(/^[ \t]+/, "", text) } text == ENVIRON["MUTANT_OLD"] { print NR }' \
      "$copy/$file" 2> /dev/null)
    if [[ -z $matches || $matches == *$'\n'* ]]; then
      echo "line-gone" > "$copy/status"
      echo "$file no longer holds the line (remove the row)" > "$copy/detail"
      return
    fi
    echo "$matches" > "$copy/moved"
    line=$matches
    found=$(sed -n "${line}p" "$copy/$file")
  fi
  local indent=${found%%[![:space:]]*}
  MUTANT_TEXT="$indent$new" awk -v target="$line" 'NR == target { print ENVIRON["MUTANT_TEXT"]; next } { print }' \
    "$copy/$file" > "$copy/mutant.sv" && mv "$copy/mutant.sv" "$copy/$file"
  if cmp -s "$copy/$file" "$root/$file"; then
    echo "no-build" > "$copy/status"
    echo "the change left the file as it was" > "$copy/detail"
    return
  fi

  local limit
  limit=$(cat "$build/baseline/$test/limit")
  local module=${file##*/}
  run_copy "$copy" "$test" "$limit" "${module%.sv}"

  # An accepted survivor holds only with its proof, complete for an
  # equivalent row and in pieces for a waived one
  if [[ $(cat "$copy/status") == survived && -n $survivor ]]; then
    if dv/mutants/prove.sh "$id" "$copy/$file" "$copy/proof" > "$copy/proof.log" 2>&1; then
      echo "${survivor%%:*}" > "$copy/status"
      echo "${survivor#*: } (proof passes)" > "$copy/detail"
    else
      echo "survivor, and its proof fails: $(tail -n 1 "$copy/proof.log")" > "$copy/detail"
    fi
  fi
}

# Simple job pool
pool() {
  local function=$1
  shift
  local item
  for item in "$@"; do
    while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
      wait -n
    done
    "$function" "$item" &
  done
  wait
}

# Baseline from the runs of make test, which are the same test, build and
# seed on the unchanged RTL. Every seed must have passed in this make, and a
# missing or failed run fails the baseline.
reuse_baseline() {
  local test=$1
  shift
  local copy=$build/baseline/$test
  local run_dir result seconds longest=0 problems=""
  rm -rf "$copy"
  mkdir -p "$copy"
  [[ $# -gt 0 ]] || problems="no seed runs given, "
  for run_dir in "$@"; do
    result=$(cat "$run_dir/result" 2> /dev/null || echo "FAIL (no result)")
    seconds=$(cat "$run_dir/seconds" 2> /dev/null)
    if [[ $result != PASS ]]; then
      problems+="seed ${run_dir##*/} $result, "
    elif [[ ! $seconds =~ ^[0-9]+$ ]]; then
      problems+="seed ${run_dir##*/} has no run time, "
    elif [[ $seconds -gt $longest ]]; then
      longest=$seconds
    fi
  done
  printf '%s\n' "$@" > "$copy/runs"
  if [[ -n $problems ]]; then
    echo "no-result" > "$copy/status"
    echo "${problems%, } in make test" > "$copy/detail"
  else
    echo "survived" > "$copy/status"
    echo "$# seeds passed in make test" > "$copy/detail"
    echo "$longest" > "$copy/seconds"
  fi
}

# Limit of the mutants of a test, from its baseline, with the line to report
finish_baseline() {
  local test=$1
  local copy=$build/baseline/$test
  local status seconds limit
  status=$(cat "$copy/status" 2> /dev/null || echo no-result)
  if [[ $status == survived ]]; then
    seconds=$(cat "$copy/seconds")
    limit=$((seconds * time_factor))
    [[ $limit -lt $time_floor ]] && limit=$time_floor
    echo "$limit" > "$copy/limit"
    printf 'baseline %-16s passes (%s), longest seed %s s, mutant limit %s s a seed\n' "$test" \
      "$(cat "$copy/detail")" "$seconds" "$limit" \
      > "$build/baseline/$test.line"
  else
    printf 'baseline %-16s FAILS (%s), so its mutants cannot run\n' "$test" "$(cat "$copy/detail" 2> /dev/null)" \
      > "$build/baseline/$test.line"
  fi
}

# A mutant runs only once its test has passed on the unchanged RTL
run_mutant_checked() {
  local id=$1 test
  IFS=$'\t' read -r _ _ _ _ _ _ _ test _ _ <<< "${row_of[$id]}"
  [[ -f $build/baseline/$test/limit ]] && run_mutant "$id"
}

report() {
  local id file line old new operator class test ci survivor
  local is_selected chosen where label status detail is_known name
  local tests_seen=" " passed=0 failed=0 known=0
  for id in "${selected[@]}"; do
    IFS=$'\t' read -r _ _ _ _ _ _ _ test _ _ <<< "${row_of[$id]}"
    [[ $tests_seen == *" $test "* ]] && continue
    tests_seen+="$test "
    cat "$build/baseline/$test.line" 2> /dev/null \
      || printf 'baseline %-16s FAILS (no result), so its mutants cannot run\n' "$test"
  done

  # One line a mutant in table order
  for id in "${order[@]}"; do
    IFS=$'\t' read -r _ file line old new operator class test ci survivor <<< "${row_of[$id]}"
    is_selected=""
    for chosen in "${selected[@]}"; do
      [[ $chosen == "$id" ]] && is_selected=1
    done
    where="$file:$line $operator ($test)"
    if [[ -z $is_selected ]]; then
      [[ $ci == yes ]] && label=not-run || label=not-in-ci
      printf '%-9s %s %s\n' "$label" "$id" "$where"
      continue
    fi
    if [[ ! -f $build/baseline/$test/limit ]]; then
      status=baseline-fails
      detail="the test fails on the unchanged RTL"
    else
      status=$(cat "$build/$id/status" 2> /dev/null || echo no-result)
      detail=$(cat "$build/$id/detail" 2> /dev/null)
      [[ -f $build/$id/moved ]] && detail+=" (line moved to $(cat "$build/$id/moved"))"
    fi
    is_known=""
    for name in ${KNOWN_SURVIVORS:-}; do
      [[ $name == "$id" && ( $status == survived || $status == time-out ) ]] && is_known=1
    done
    if [[ $status == killed || $status == equivalent || $status == waived ]]; then
      passed=$((passed + 1))
    elif [[ -n $is_known ]]; then
      known=$((known + 1))
      detail+=" (known survivor, README known issues)"
    else
      failed=$((failed + 1))
    fi
    printf '%-9s %s %s  %s\n' "$status" "$id" "$where" "$detail"
  done

  local started seconds
  started=$(cat "$build/started" 2> /dev/null || echo "$EPOCHSECONDS")
  seconds=$((EPOCHSECONDS - started))
  if [[ -n $jobs ]]; then
    echo "mutants: $seconds s on $jobs jobs"
  else
    echo "mutants: $seconds s on make's job slots"
  fi
  [[ $known -gt 0 ]] && echo "known survivors, listed in the README known issues: $known"
  echo "$passed passed, $failed failed"
  [[ $failed -eq 0 ]]
}

setup() {
  rm -rf "$build"
  mkdir -p "$build"
  echo "$EPOCHSECONDS" > "$build/started"
}

# Steps under make
case $step in
  "") ;;
  setup)
    setup
    exit 0
    ;;
  baseline)
    [[ $# -ge 2 ]] || fail_setup "step baseline takes a test and its run folders"
    reuse_baseline "$@"
    finish_baseline "$1"
    exit 0
    ;;
  mutant)
    [[ $# -eq 1 && -n ${row_of[$1]:-} ]] || fail_setup "step mutant takes one ID of the table"
    [[ -f $build/first-mutant ]] || echo "$EPOCHSECONDS" > "$build/first-mutant"
    run_mutant_checked "$1"
    # times must not run in a pipeline, whose subshell has no children
    if [[ -d $build/$1 ]]; then
      times > "$build/$1/times"
      awk '{ split($1, user, "m"); split($2, kernel, "m");
        sum += 60 * (user[1] + kernel[1]) + user[2] + kernel[2] } END { printf "%.1f\n", sum }' \
        "$build/$1/times" > "$build/$1/cpu"
    fi
    exit 0
    ;;
  report)
    report
    exit
    ;;
  *) fail_setup "no step $step" ;;
esac

# Whole run with its own pool
setup
declare -A tests_used
for id in "${selected[@]}"; do
  IFS=$'\t' read -r _ _ _ _ _ _ _ test _ _ <<< "${row_of[$id]}"
  tests_used[$test]=1
done
pool run_baseline "${!tests_used[@]}"
for test in "${!tests_used[@]}"; do
  finish_baseline "$test"
done
pool run_mutant_checked "${selected[@]}"
report
