#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the unchanged RTL with SymbiYosys.
# Usage: dv/mutants/prove.sh ID MUTATED_FILE WORK_DIR
# dv/mutants/equivalence/ID.sv holds a miter with the top module "miter" that
# instantiates the unchanged module and its copy renamed to NAME_mutant.
# Exits 0 only on a complete proof. Run it from the repository root.
set -u

if [[ $# -ne 3 ]]; then
  echo "usage: $0 ID MUTATED_FILE WORK_DIR"
  exit 1
fi

id=$1
mutated=$(realpath "$2")
work=$(realpath -m "$3")
miter=dv/mutants/equivalence/$id.sv
[[ -f $miter ]] || { echo "$id: no miter $miter"; exit 1; }
command -v sby > /dev/null || { echo "$id: sby is not on PATH"; exit 1; }

# The unchanged file of the same name under rtl/
name=${mutated##*/}
module=${name%.sv}
gold=$(find rtl -name "$name" -not -path '*/pkg/*' | head -n 1)
[[ -n $gold ]] || { echo "$id: no rtl file $name"; exit 1; }

rm -rf "$work"
mkdir -p "$work"
sed -e "s/^module $module\\b/module ${module}_mutant/" "$mutated" > "$work/gate.sv"
grep -q "^module ${module}_mutant" "$work/gate.sv" || { echo "$id: module $module not found"; exit 1; }

cat > "$work/$id.sby" << EOF
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I . nd_pkg.sv nd_reg_pkg.sv gold.sv gate.sv miter.sv --top miter
prep -top miter
async2sync
dffunmap

[files]
$PWD/rtl/pkg/nd_assert.svh
$PWD/rtl/pkg/nd_pkg.sv
$PWD/rtl/pkg/nd_reg_pkg.sv
gold.sv $PWD/$gold
gate.sv $work/gate.sv
miter.sv $PWD/$miter
EOF

(cd "$work" && sby -f "$id.sby") > "$work/sby.log" 2>&1
status=$(cat "$work/$id/status" 2> /dev/null)
if [[ ${status%% *} == PASS ]]; then
  echo "$id: proved equivalent"
  exit 0
fi
echo "$id: no proof (${status:-no status}); see $work/sby.log"
exit 1
