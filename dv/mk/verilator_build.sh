#!/usr/bin/env bash
# Build one testbench with Verilator.
# Usage: dv/mk/verilator_build.sh BUILD_DIR TOP FILE_LIST C_SOURCES...
# On failure the binary is removed, so every run of the test fails too.
set -u

build_dir=$1
top=$2
files=$3
shift 3

mkdir -p "$build_dir/c"
rm -f "$build_dir/Vtb"
log=$build_dir/build.log
: > "$log"

# The C model is plain C, and Verilator would compile it as C++, so we build
# the C sources here and hand Verilator the objects
sources=()
for source in "$@"; do
  if [[ $source == *.c ]]; then
    object=$build_dir/c/$(basename "${source%.c}").o
    if ! gcc -O2 -std=gnu11 -fPIC -Idv/model -c "$source" -o "$object" >> "$log" 2>&1; then
      rm -f "$build_dir/Vtb"
      echo "FAIL   build of $top  $log"
      tail -n 15 "$log" | sed 's/^/       | /'
      exit 0
    fi
    sources+=("$(realpath "$object")")
  else
    sources+=("$source")
  fi
done

# Registers and X assignments start random, drawn from the run's seed
if verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal \
  --x-assign unique --x-initial unique \
  -f "$files" "${sources[@]}" --top-module "$top" \
  --Mdir "$build_dir/obj" -o ../Vtb -j "${VERILATOR_JOBS:-2}" >> "$log" 2>&1; then
  echo "BUILT  $top  $log"
else
  rm -f "$build_dir/Vtb"
  echo "FAIL   build of $top  $log"
  tail -n 15 "$log" | sed 's/^/       | /'
fi
exit 0
