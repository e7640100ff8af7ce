#!/usr/bin/env bash
# Prove a synthesized netlist equal to its RTL with eqcheck.
# Usage: tools/equiv.sh WORK_DIR TOP NETLIST PARAMS BOXES FILE_LIST...
# Run from the repository root. The reference is written by gatesyn from the
# same sources and parameters, with the modules in BOXES (may be empty) left
# as black boxes, which eqcheck compares at their pins. A folder stages/ beside
# the netlist, from synthesis with --stages, guides the search. eqcheck runs
# inside WORK_DIR, which must be a real folder, with its inputs one folder
# below, in WORK_DIR/in. Only exit 0 is a pass; 2 (no answer, such as a spent
# budget) fails like a difference.
# EQUIV_JOB_LINES adds lines to the job file, each 'key: value' on its own
# line, for a block whose proof needs a rule set otherwise.
# EQUIV_BUDGET_S sets the wall budget in seconds (default 1200) and
# EQUIV_BUDGET_GB the memory budget (default 4); a spent budget fails.
# EQUIV_STAGES names the stages folder of another synthesis run, for a routed
# netlist, whose own folder has none.
set -u -o pipefail

work=$1
top=$2
netlist=$3
params=$4
boxes=$5
shift 5

flow_home=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}
lib_dir=$flow_home/platforms/asap7/lib/NLDM
budget=${EQUIV_BUDGET_S:-1200}
memory=${EQUIV_BUDGET_GB:-4}

for tool in gatesyn eqcheck; do
  command -v $tool > /dev/null || { echo "equiv: $tool not found" >&2; exit 1; }
done
[[ -s $netlist ]] || { echo "equiv: no netlist $netlist" >&2; exit 1; }
stages=${EQUIV_STAGES:-$(dirname "$netlist")/stages}

# The same Liberty files as synthesis, macros last
libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/fakeregfile_128x64.lib"
)

mkdir -p "$work"
work=$(realpath "$work")
rm -rf "$work/in" "$work/report.json" "$work/eqcheck.log" "$work/eqcheck.out"
mkdir -p "$work/in"

args=(--top "$top" -o "$work/in/ref.v" --findings "$work/in/findings.txt")
for lib in "${libs[@]}"; do
  args+=(--lib "$lib")
done
for param in $params; do
  args+=(-G "$param")
done
for box in $boxes; do
  args+=(--blackbox "$box")
done
for list in "$@"; do
  args+=(-f "$list")
done
if ! gatesyn ref "${args[@]}" > "$work/ref.log" 2>&1 || [[ ! -s $work/in/ref.v ]]; then
  tail -n 20 "$work/ref.log"
  echo "equiv $top: FAILED (no reference written)"
  exit 1
fi

# An x or undriven net of the reference is left free (golden_x: free), so the
# netlist must agree whatever value it takes. The findings are listed.
notes=$(grep -c -E '^(x|undriven|full_case|parallel_case|z)\b' "$work/in/findings.txt")
if [[ $notes -gt 0 ]]; then
  echo "equiv $top: the reference has $notes findings of unknown values, held free:"
  grep -E '^(x|undriven|full_case|parallel_case|z)\b' "$work/in/findings.txt" | sort | uniq -c | head -n 10
fi

cp "$netlist" "$work/in/net.v"

# Synthesis writes the parameters of a box instance, which eqcheck refuses.
# The reference has one box of each name, built at its default parameters, so
# the copy drops them where every instance has the same set, and the set is
# listed so that it can be held against the box's own proof.
for box in $boxes; do
  sets=$(grep -o -E "^ *$box #\(.*\) [^ ]+ *\($" "$work/in/net.v" \
    | sed -E "s/^ *$box (#\(.*\)) [^ ]+ *\($/\1/" | sort -u)
  [[ -z $sets ]] && continue
  if [[ $(wc -l <<< "$sets") -ne 1 ]]; then
    echo "equiv $top: FAILED (instances of box $box have several parameter sets)"
    exit 1
  fi
  echo "equiv $top: parameters $sets dropped from the instances of box $box"
  sed -i -E "s/^( *$box) #\(.*\) ([^ ]+ *\()$/\1 \2/" "$work/in/net.v"
done
hints=""
if [[ -d $stages ]]; then
  cp -r "$stages" "$work/in/st"
  hints="hints: ['in/st']"
fi
[[ -f $work/in/ref.v.boxes ]] || : > "$work/in/ref.v.boxes"

lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$work/job.yaml" << JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
$hints
budget_wall_s: $budget
budget_rss_gb: $memory
report_json: report.json
log_file: eqcheck.log
${EQUIV_JOB_LINES:-}
JOB

started=$SECONDS
(cd "$work" && eqcheck --config job.yaml) > "$work/eqcheck.out" 2>&1
status=$?
seconds=$((SECONDS - started))
if [[ $status -ne 0 ]]; then
  tail -n 20 "$work/eqcheck.out"
  case $status in
    1) reason="not equivalent" ;;
    2) reason="no answer" ;;
    *) reason="refused or could not run" ;;
  esac
  echo "equiv $top $params: FAILED (exit $status, $reason, ${seconds} s), see $work"
  exit 1
fi
echo "equiv $top $params: equivalent (${seconds} s)"
