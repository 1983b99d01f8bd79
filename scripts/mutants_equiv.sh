#!/usr/bin/env bash
# ============================================================================
# mutants_equiv.sh : eqy proof that a surviving mutant is equivalent
# ============================================================================
# Usage: scripts/mutants_equiv.sh <mutant dir> <file>
# Compares the module of <file> in rtl/ (gold) with the mutated copy under
# <mutant dir>/ (gate). Prints PASS or FAIL and exits with 0 only on a proof.

set -uo pipefail

dir=$1
file=$2
module=$(basename "$file" .v)
work=$dir/eqy

command -v eqy > /dev/null || { echo "FAIL equivalence: eqy is not on PATH"; exit 1; }
[[ -f $dir/$file ]] || { echo "FAIL equivalence: $dir/$file is missing"; exit 1; }

rm -rf "$work"
mkdir -p "$work"

# Every other RTL file is read as it is, so submodules resolve on both sides.
others=$(find rtl -name '*.v' ! -path "$file" | sort | sed "s#^#$(pwd)/#" | tr '\n' ' ')
includes="-I$(pwd)/rtl/include $(find rtl -mindepth 1 -maxdepth 1 -type d | sed "s#^#-I$(pwd)/#" | tr '\n' ' ')"

cat > "$work/mutant.eqy" << CONFIG
[gold]
read_verilog $includes $others $(pwd)/$file
prep -top $module

[gate]
read_verilog $includes $others $(realpath "$dir/$file")
prep -top $module

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
CONFIG

# Netlists that Yosys optimizes to the same text are equivalent, which settles
# most mutants in seconds; eqy is run on the others.
for side in gold gate; do
  source=$(pwd)/$file
  [[ $side == gate ]] && source=$(realpath "$dir/$file")
  yosys -q -p "read_verilog $includes $others $source; prep -top $module; flatten;
    opt -full; opt_clean -purge; rename -enumerate; write_verilog -noattr $work/$side.v" \
    > "$work/$side.log" 2>&1
done
if [[ -s $work/gold.v ]] && cmp -s "$work/gold.v" "$work/gate.v"; then
  echo "PASS equivalence of $module: identical netlists after Yosys optimization"
  exit 0
fi

# Netlists that differ only a little are matched net by net by Yosys's own
# equivalence checker, with induction over the flops.
if [[ -s $work/gold.v && -s $work/gate.v ]] &&
  timeout "${EQUIV_TIMEOUT:-600}" yosys -q -p "read_verilog $work/gold.v; rename $module gold;
    read_verilog $work/gate.v; rename $module gate; proc; opt_clean;
    equiv_make gold gate equiv; hierarchy -top equiv; equiv_simple; equiv_induct;
    equiv_status -assert" > "$work/equiv.log" 2>&1; then
  echo "PASS equivalence of $module proved by Yosys equiv_simple and equiv_induct"
  exit 0
fi

if (cd "$work" && timeout "${EQUIV_TIMEOUT:-600}" eqy -f mutant.eqy) > "$work/eqy.log" 2>&1 &&
  grep -q 'DONE (PASS' "$work/eqy.log"; then
  echo "PASS equivalence of $module proved by eqy"
  exit 0
fi
echo "FAIL equivalence of $module not proved, see $work/eqy.log"
exit 1
