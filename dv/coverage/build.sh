#!/usr/bin/env bash
# Build one testbench with Verilator line, branch and cover-property counters.
# Usage: dv/coverage/build.sh BUILD_DIR TOP FILE_LIST C_SOURCES...
# On failure the binary is removed, so the run of the test fails too.
set -u

build_dir=$1
top=$2
files=$3
shift 3

mkdir -p "$build_dir/c"
rm -f "$build_dir/Vtb"
log=$build_dir/build.log
: > "$log"

fail() {
  rm -f "$build_dir/Vtb"
  echo "FAIL   coverage build of $top  $log"
  tail -n 15 "$log" | sed 's/^/       | /'
  exit 0
}

# The C model is plain C, which Verilator would compile as C++, so it is
# built here and handed over as objects
sources=()
for source in "$@"; do
  if [[ $source == *.c ]]; then
    object=$build_dir/c/$(basename "${source%.c}").o
    gcc -O2 -std=gnu11 -fPIC -Idv/model -c "$source" -o "$object" >> "$log" 2>&1 || fail
    sources+=("$(realpath "$object")")
  else
    sources+=("$source")
  fi
done

# Same options as the test build, plus line (with branch) and cover-property
# counters
verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal \
  --x-assign unique --x-initial unique \
  --coverage-line --coverage-user \
  -f "$files" "${sources[@]}" --top-module "$top" \
  --Mdir "$build_dir/obj" -o ../Vtb -j "${VERILATOR_JOBS:-2}" >> "$log" 2>&1 || fail
echo "BUILT  $top (coverage)  $log"
exit 0
