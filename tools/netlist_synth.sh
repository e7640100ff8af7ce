#!/usr/bin/env bash
# Synthesize one block with gatesyn for the netlist tests and the equivalence
# check, at the slow corner of the ASAP7 RVT cells.
# Usage: tools/netlist_synth.sh OUT_DIR TOP PARAMS SDC FILE_LIST...
# PARAMS is a list of NAME=VALUE overrides of the top (may be empty). SDC names
# a constraint file, or is empty for a plain 480 MHz period on every clock.
# OUT_DIR gets net.v, stages/ (for eqcheck), cells.txt and synth.log.
# NETLIST_SYNTH_KEEP lists the modules kept whole (default nd_tmr_copy); set it
# empty for a top that holds none of them, which gatesyn refuses otherwise.
# NETLIST_SYNTH_BOXES lists modules left as instances of black boxes, and
# NETLIST_SYNTH_MODELS the Liberty timing models of those boxes.
set -u -o pipefail

out=$1
top=$2
params=$3
sdc=$4
shift 4

flow_home=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}
lib_dir=$flow_home/platforms/asap7/lib/NLDM

if ! command -v gatesyn > /dev/null; then
  echo "netlist synth: gatesyn not found" >&2
  exit 1
fi

libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  # Macros last, because the first Liberty file sets the time unit
  "$lib_dir/fakeregfile_128x64.lib"
  ${NETLIST_SYNTH_MODELS:-}
)
for lib in "${libs[@]}"; do
  [[ -f $lib ]] || { echo "netlist synth: missing $lib" >&2; exit 1; }
done

args=(--top "$top" --threads 2 --same-polarity)
for module in ${NETLIST_SYNTH_KEEP-nd_tmr_copy}; do
  args+=(--keep "$module")
done
for module in ${NETLIST_SYNTH_BOXES:-}; do
  args+=(--blackbox "$module")
done
for lib in "${libs[@]}"; do
  args+=(--lib "$lib")
done
for param in $params; do
  args+=(-G "$param")
done
if [[ -n $sdc ]]; then
  args+=(--sdc "$sdc")
else
  args+=(--period 2083)
fi
for pattern in '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*'; do
  args+=(--dont-use "$pattern")
done
for list in "$@"; do
  args+=(-f "$list")
done

rm -rf "$out"
mkdir -p "$out"
gatesyn "${args[@]}" --stages "$out/stages" --stat "$out/cells.txt" -o "$out/net.v" \
  > "$out/synth.log" 2>&1
status=$?
if [[ $status -ne 0 || ! -s $out/net.v ]]; then
  tail -n 30 "$out/synth.log"
  echo "netlist synth $top: FAILED (exit $status), log in $out/synth.log"
  exit 1
fi
echo "netlist synth $top $params: $out/net.v"
