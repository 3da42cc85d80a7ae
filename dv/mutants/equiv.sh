#!/usr/bin/env bash
# Mutant equivalence proof
set -euo pipefail

# Prove that a mutated RTL file is sequentially equivalent to the original by induction
usage() {
  echo "usage: $0 RTL_DIR ORIGINAL MUTATED TOP WORK_DIR" >&2
  exit 2
}
[ $# -eq 5 ] || usage
rtl_dir=$1
original=$2
mutated=$3
top=$4
work=$5
command -v yosys > /dev/null || { echo "equiv: FAIL: yosys is not installed" >&2; exit 1; }
mkdir -p "$work"

# Read both versions with the package, then match, simplify and prove the pairs of cells
cat > "$work/equiv.ys" << EOF2
read_slang -DSYNTHESIS -I $rtl_dir $rtl_dir/fa_pkg.sv $original --top $top
prep -top $top
rename $top gold
design -stash gold
read_slang -DSYNTHESIS -I $rtl_dir $rtl_dir/fa_pkg.sv $mutated --top $top
prep -top $top
rename $top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
EOF2
echo "equiv: proving $top in $(basename "$mutated") equal to the original"
if yosys -q -l "$work/equiv.log" "$work/equiv.ys" > /dev/null 2>&1 &&
  grep -q "Equivalence successfully proven" "$work/equiv.log"; then
  echo "equiv: proven"
else
  echo "equiv: FAIL: not proven, see $work/equiv.log"
  exit 1
fi
