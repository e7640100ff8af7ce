#!/usr/bin/env bash
# Verilator build of the target testbench, with the core and the column as
# hierarchical blocks.
# Usage: dv/targets/verilator_build.sh BUILD_DIR FILE_LIST THREADS C_SOURCES...
set -u

build_dir=$1
files=$2
threads=$3
shift 3

mkdir -p "$build_dir/c"
rm -f "$build_dir/Vtb"
log=$build_dir/build.log
: > "$log"

fail() {
  rm -f "$build_dir/Vtb"
  echo "FAIL   Verilator build of $files  $log"
  tail -n 15 "$log" | sed 's/^/       | /'
  exit 1
}

# C sources, built here as C
objects=()
for source in "$@"; do
  object=$build_dir/c/$(basename "${source%.c}").o
  gcc -O2 -std=gnu11 -fPIC -Idv/model -c "$source" -o "$object" >> "$log" 2>&1 || fail
  objects+=("$(realpath "$object")")
done

# Verilator, with random start state and assertions. It verilates the blocks
# itself through a generated makefile, which names each block's two outputs in
# one rule, so a parallel make would run every block twice at once. We keep
# the caller's job server away from that step and compile in parallel after.
start=$EPOCHREALTIME
unset MAKEFLAGS
/usr/bin/time -v -o "$build_dir/verilate.time" \
  verilator --cc --exe --main --timing --hierarchical --assert --timescale 1ns/1ps -Wno-fatal \
  --x-assign unique --x-initial unique \
  --threads "$threads" --hierarchical-threads "$threads" +define+TB_CORE_BLOCK \
  dv/targets/hier.vlt -f "$files" "${objects[@]}" --top-module tb_top \
  -CFLAGS -O2 --Mdir "$build_dir/obj" -o ../Vtb >> "$log" 2>&1 || fail
/usr/bin/time -v -o "$build_dir/compile.time" \
  make -C "$build_dir/obj" -f Vtb_top_hier.mk -j "${VERILATOR_JOBS:-2}" hier_build >> "$log" 2>&1 || fail
[[ -x $build_dir/Vtb ]] || fail

# Wall time of the whole build and the largest process of any step
seconds=$(awk -v start="$start" -v end="$EPOCHREALTIME" 'BEGIN { printf "%.0f", end - start }')
peak=$(cat "$build_dir"/{verilate,compile}.time | awk -F': ' '/Maximum resident/ && $2 > peak { peak = $2 }
  END { printf "%.1f", peak / 1048576 }')
echo "build seconds $seconds, peak memory $peak GB" > "$build_dir/build.figures"
echo "BUILT  $files  $seconds s, peak $peak GB  $log"
