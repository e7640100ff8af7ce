#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the unchanged RTL.
# Usage: dv/mutants/prove.sh ID MUTATED_FILE WORK_DIR
# dv/mutants/equivalence/ID.eqy holds the strategy of an EQY run on the changed
# module, for a mutant with no effect on the registers. ID.pieces splits a
# larger proof into EQY runs on several modules (dv/mutants/prove_pieces.py).
# Otherwise ID.sv holds a SymbiYosys miter with the top module "miter", which
# instantiates the unchanged module and its copy renamed to NAME_mutant, both
# from reset.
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
strategy=dv/mutants/equivalence/$id.eqy
pieces=dv/mutants/equivalence/$id.pieces
if [[ -f $pieces ]]; then
  exec python3 dv/mutants/prove_pieces.py "$id" "$mutated" "$work"
fi
[[ -f $miter || -f $strategy ]] || { echo "$id: no proof in dv/mutants/equivalence"; exit 1; }
command -v sby > /dev/null || { echo "$id: sby is not on PATH"; exit 1; }

# The unchanged file of the same name under rtl/
name=${mutated##*/}
module=${name%.sv}
gold=$(find rtl -name "$name" -not -path '*/pkg/*' | head -n 1)
[[ -n $gold ]] || { echo "$id: no rtl file $name"; exit 1; }

rm -rf "$work"
mkdir -p "$work"

# The reader has no $onehot0, so both sides get the same plain expression
onehot='s/\$onehot0\(([A-Za-z_][A-Za-z0-9_]*)\)/((\1 \& (\1 - 1'"'"'b1)) == '"'"'0)/g'

if [[ -f $strategy ]]; then
  command -v eqy > /dev/null || { echo "$id: eqy is not on PATH"; exit 1; }
  sed -E "$onehot" "$gold" > "$work/gold.sv"
  sed -E "$onehot" "$mutated" > "$work/gate.sv"
  {
    for side in gold gate; do
      echo "[$side]"
      echo "read_slang -DSYNTHESIS -I $PWD/rtl/pkg $PWD/rtl/pkg/nd_pkg.sv $PWD/rtl/pkg/nd_reg_pkg.sv $work/$side.sv --top $module"
      echo "prep -top $module"
      echo
    done
    cat "$strategy"
  } > "$work/$id.eqy"
  if (cd "$work" && eqy -j "$(nproc 2> /dev/null || echo 2)" -f "$id.eqy") > "$work/eqy.log" 2>&1; then
    echo "$id: proved equivalent"
    exit 0
  fi
  echo "$id: no proof; see $work/eqy.log"
  exit 1
fi

sed -E -e "$onehot" -e "s/^module $module\\b/module ${module}_mutant/" "$mutated" > "$work/gate.sv"
sed -E "$onehot" "$gold" > "$work/gold.sv"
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
gold.sv $work/gold.sv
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
