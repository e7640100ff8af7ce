#!/usr/bin/env bash
# Build one testbench with Verilator, with line, branch and cover counters.
# Usage: dv/mk/verilator_build.sh BUILD_DIR TOP FILE_LIST C_SOURCES...
# On failure the binary is removed, so every run of the build fails too.
set -u

build_dir=$1
top=$2
files=$3
shift 3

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

# The C model is plain C, and Verilator would compile it as C++, so we build
# the C sources here and hand Verilator the objects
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

# Registers and X assignments start random, drawn from the run's seed
verilator --cc --exe --main --timing --assert --timescale 1ns/1ps -Wno-fatal \
  --x-assign unique --x-initial unique \
  --coverage-line --coverage-user \
  -f "$files" "${sources[@]}" --top-module "$top" \
  --output-groups "${VERILATOR_GROUPS:-4}" \
  --Mdir "$build_dir/obj" -o ../Vtb >> "$log" 2>&1 || fail

# The C++ compile takes most of the build, and the runs are short, so it is
# built with light optimization. Under make it shares make's job slots, and
# only the job flags are passed on, not the caller's variables.
optimize=${VERILATOR_OPT:--O1}
jobserver=$(grep -o -e '--jobserver-auth=[^ ]*' <<< "${MAKEFLAGS:-}")
if [[ -n $jobserver ]]; then
  export MAKEFLAGS="-j $jobserver"
  jobs=()
else
  unset MAKEFLAGS
  jobs=(-j "${VERILATOR_JOBS:-2}")
fi
make -s -C "$build_dir/obj" -f "V$top.mk" "${jobs[@]}" \
  OPT_FAST="$optimize" OPT_SLOW="$optimize" OPT_GLOBAL="$optimize" >> "$log" 2>&1 || fail
[[ -x $build_dir/Vtb ]] || fail

# Wall time, and the processor time of every step
seconds=$(awk -v start="$start" -v end="$EPOCHREALTIME" 'BEGIN { printf "%.0f", end - start }')
times > "$build_dir/times"
cpu=$(awk 'NR == 2 { split($1, user, "m"); split($2, kernel, "m");
  printf "%.0f", 60 * (user[1] + kernel[1]) + user[2] + kernel[2] }' "$build_dir/times")
echo "BUILT  $top ($files)  $seconds s, $cpu s of processor time  $log"
exit 0
