#!/usr/bin/env bash
# Simulate a testbench around a synthesized netlist with Poppy, from unknown
# values, with the ASAP7 RVT cell models and no timing.
# Usage: tools/netlist_sim.sh RUN_DIR TOP SEED TB_LIST NETLIST [EXTRA...]
# EXTRA words (plusargs, +incdir+, further files) go to the simulator as they
# are. The run log is RUN_DIR/run.log; only exit 0 and TEST PASSED pass.
# NETLIST_SIM_TIMEOUT bounds the run in seconds (default 1800), and a run
# that reaches it fails.
set -u -o pipefail

run=$1
top=$2
seed=$3
list=$4
netlist=$5
shift 5

flow_home=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}
cells=$flow_home/platforms/asap7/verilog/stdcell

if ! command -v poppy > /dev/null; then
  echo "netlist sim: poppy not found" >&2
  exit 1
fi
[[ -f $netlist ]] || { echo "netlist sim: no netlist $netlist" >&2; exit 1; }

models=()
for model in "$cells"/asap7sc7p5t_*_RVT_*.v "$cells/empty.v"; do
  [[ -f $model ]] || { echo "netlist sim: missing cell models in $cells" >&2; exit 1; }
  models+=(-v "$model")
done

mkdir -p "$run"
timeout "${NETLIST_SIM_TIMEOUT:-1800}" poppy sim --timescale 1ns/1ps -nospecify -f "$list" "$netlist" "${models[@]}" \
  --top "$top" --seed "$seed" +seed="$seed" "$@" > "$run/run.log" 2>&1
status=$?
if [[ $status -eq 0 ]] && grep -q 'TEST PASSED' "$run/run.log"; then
  echo "PASS   $top seed $seed  $run/run.log"
  exit 0
fi
tail -n 20 "$run/run.log"
[[ $status -eq 124 ]] && echo "netlist sim: time-out after ${NETLIST_SIM_TIMEOUT:-1800} s"
echo "FAIL   $top seed $seed (exit $status)  $run/run.log"
exit 1
