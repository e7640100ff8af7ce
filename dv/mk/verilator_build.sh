#!/usr/bin/env bash
# Build one testbench with Verilator, with line, branch and cover counters.
# Usage: dv/mk/verilator_build.sh BUILD_DIR TOP FILE_LIST [C_SOURCES...] [-- VERILATOR_ARGS...]
# On failure the binary is removed, so every run of the build fails too.
set -u

build_dir=$1
top=$2
files=$3
shift 3
inputs=()
while [[ $# -gt 0 && $1 != -- ]]; do
  inputs+=("$1")
  shift
done
[[ $# -gt 0 ]] && shift
extra=("$@")

obj=$build_dir/obj
mkdir -p "$build_dir/c"
rm -f "$build_dir/Vtb"
log=$build_dir/build.log
: > "$log"
start=$EPOCHREALTIME

fail() {
  rm -f "$build_dir/Vtb"
  echo "FAIL   build of $top ($files)  $log"
  tail -n 15 "$log" | sed 's/^/       | /'
  exit 0
}

# Every build compiles the same Verilator runtime and C model, and the chip
# builds share the core block's C++, so the compiles go through the compiler
# cache when make names its folder. The cache starts empty with the build
# folder, so it only shares objects within one build folder.
cache=
cache_note=
if [[ -n ${CCACHE_DIR:-} ]]; then
  if command -v ccache > /dev/null; then
    cache=ccache
  else
    cache_note=", no compiler cache (ccache not found)"
  fi
fi

# The C model is plain C, and Verilator would compile it as C++, so we build
# the C sources here and hand Verilator the objects
sources=()
for source in "${inputs[@]}"; do
  if [[ $source == *.c ]]; then
    object=$build_dir/c/$(basename "${source%.c}").o
    $cache gcc -O2 -std=gnu11 -fPIC -Idv/model -c "$source" -o "$object" >> "$log" 2>&1 || fail
    sources+=("$(realpath "$object")")
  else
    sources+=("$source")
  fi
done

# Hierarchical blocks
hier_config=
for ((i = 0; i < ${#extra[@]}; i++)); do
  [[ ${extra[i]} == --hierarchical ]] && hier_config=${extra[i + 1]:-}
done
if [[ -n $hier_config && ! -f $hier_config ]]; then
  echo "no block configuration: $hier_config" >> "$log"
  fail
fi

# Simulation loop of our own. It finds the model class in a header of the
# build folder, not in a -D flag, because Verilator hands its C flags to the
# core block too, and a flag that names the top would keep the block's
# objects of one testbench from being reused by another through the cache.
harness=$(realpath dv/tb/verilator_main.cpp)
mkdir -p "$obj"
printf '#include "V%s.h"\n#define ND_MODEL V%s\n' "$top" "$top" > "$obj/verilator_model.h"

# Registers and X assignments start random, drawn from the run's seed
verilate=(verilator --cc --exe --timing --assert --timescale 1ns/1ps -Wno-fatal
  --x-assign unique --x-initial unique
  --coverage-line --coverage-user
  "$harness"
  -f "$files" "${sources[@]}" --top-module "$top"
  --output-groups "${VERILATOR_GROUPS:-4}"
  --Mdir "$obj" -o ../Vtb "${extra[@]}")

# The C++ compile takes most of the build, and the runs are short, so it is
# built with light optimization. The slow-path files, which only run at
# start-up, are built without it, because they are about half of the C++ of
# a chip build. Under make it shares make's job slots, and only the job flags
# are passed on, not the caller's variables.
optimize=${VERILATOR_OPT:--O1}
optimize_slow=${VERILATOR_OPT_SLOW:--O0}
jobserver=$(grep -o -e '--jobserver-auth=[^ ]*' <<< "${MAKEFLAGS:-}")
if [[ -n $jobserver ]]; then
  makeflags="-j $jobserver"
  jobs=()
else
  makeflags=
  jobs=(-j "${VERILATOR_JOBS:-2}")
fi
compile=(make -s "${jobs[@]}" OPT_FAST="$optimize" OPT_SLOW="$optimize_slow" OPT_GLOBAL="$optimize")

if [[ -n $cache ]]; then
  compile+=(OBJCACHE=ccache)
fi

if [[ -z $hier_config ]]; then
  (unset MAKEFLAGS; "${verilate[@]}") >> "$log" 2>&1 || fail
  MAKEFLAGS=$makeflags "${compile[@]}" -C "$obj" -f "V$top.mk" >> "$log" 2>&1 || fail
else
  # Verilator writes the block and top argument files and its own makefile,
  # and would verilate everything at once. We stop it before that (MAKE=true),
  # because a bind into a block must reach the block's own verilation but not
  # the top's, where the block is a wrapper without the bound signals.
  (unset MAKEFLAGS; MAKE=true "${verilate[@]}") >> "$log" 2>&1 || fail
  top_args=$obj/V${top}__hierMkArgs.f
  [[ -f $top_args && -f $obj/V${top}_hier.mk ]] || fail
  blocks=$(sed -n 's/^ *hier_block *-module *"\([^"]*\)".*/\1/p' "$hier_config" | paste -sd '|')
  [[ -n $blocks ]] || fail
  while IFS= read -r entry; do
    if [[ -f $entry ]] && grep -qE "^\s*bind\s+($blocks)\b" "$entry"; then
      echo "bound inside its block, left out of the top: $entry" >> "$log"
    else
      printf '%s\n' "$entry"
    fi
  done < "$top_args" > "$top_args.new" || fail
  mv "$top_args.new" "$top_args"

  # Verilate, then start every block from its parent's values
  (unset MAKEFLAGS; make -s -C "$obj" -f "V${top}_hier.mk" hier_verilation) >> "$log" 2>&1 || fail
  wrappers=$(grep -l '_protectlib_seq_update(' "$obj"/V*/*.cpp 2>> "$log")
  [[ -n $wrappers ]] || fail
  for wrapper in $wrappers; do
    grep -q m_inputs_set "$wrapper" && continue
    awk -f dv/mk/verilator_block_start.awk "$wrapper" > "$wrapper.new" 2>> "$log" || fail
    mv "$wrapper.new" "$wrapper"
    rm -f "$(dirname "$wrapper")"/lib*.a
  done
  MAKEFLAGS=$makeflags "${compile[@]}" -C "$obj" -f "V${top}_hier.mk" hier_build >> "$log" 2>&1 || fail
fi
[[ -x $build_dir/Vtb ]] || fail

# Wall time, and the processor time of every step
seconds=$(awk -v start="$start" -v end="$EPOCHREALTIME" 'BEGIN { printf "%.0f", end - start }')
times > "$build_dir/times"
cpu=$(awk 'NR == 2 { split($1, user, "m"); split($2, kernel, "m");
  printf "%.0f", 60 * (user[1] + kernel[1]) + user[2] + kernel[2] }' "$build_dir/times")
echo "BUILT  $top ($files)  $seconds s, $cpu s of processor time$cache_note  $log"
exit 0
