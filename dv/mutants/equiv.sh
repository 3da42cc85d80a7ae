#!/usr/bin/env bash
# Mutant equivalence proof
set -euo pipefail

usage() {
  echo "usage: $0 RTL_DIR ORIGINAL MUTATED TOP WORK_DIR" >&2
  exit 2
}
[ $# -eq 5 ] || usage
rtl_dir=$(cd "$1" && pwd)
original=$(cd "$(dirname "$2")" && pwd)/$(basename "$2")
mutated=$(cd "$(dirname "$3")" && pwd)/$(basename "$3")
top=$4
work=$5
limit=${EQUIV_TIMEOUT:-600}
step_limit=${EQUIV_STEP_TIMEOUT:-300}
eqy=${EQY:-eqy}

for program in "$eqy" yosys timeout; do
  command -v "$program" > /dev/null || { echo "equiv: FAIL: $program is not installed" >&2; exit 1; }
done
for file in "$rtl_dir/fa_acl.f" "$rtl_dir/fa_macros_sim.f" "$original" "$mutated"; do
  [ -f "$file" ] || { echo "equiv: FAIL: $file is missing" >&2; exit 1; }
done
mkdir -p "$work"
work=$(cd "$work" && pwd)

# List the design files, with the mutated file in place of the original on the gate side
sources() {
  local replace=$1 list entry path
  for list in fa_acl.f fa_macros_sim.f; do
    while read -r entry; do
      case $entry in "" | "//"* | +*) continue ;; esac
      path="$rtl_dir/$entry"
      if [ "$replace" = yes ] && [ "$path" -ef "$original" ]; then
        path=$mutated
      fi
      printf ' %s' "$path"
    done < "$rtl_dir/$list"
  done
}
gold_sources=$(sources no)
gate_sources=$(sources yes)
[ "$gold_sources" != "$gate_sources" ] || { echo "equiv: FAIL: $original is not in the file lists"; exit 1; }

# Compare the two units as synthesis reads them. A changed line that only simulation reads
# (inside ifndef SYNTHESIS) leaves the elaborated design the same, so the mutant is equivalent
# when the two netlists, written without source locations, are the same text. The mutated
# file must hold the top module itself, because a file outside the top's hierarchy would
# leave both netlists the same. Anything else goes on to the proofs below.
write_netlist() {
  local side=$1 list=$2
  rm -f "$work/$side.il"
  cat > "$work/$side.ys" << EOF
read_slang -DSYNTHESIS -I $rtl_dir$list --top $top
prep -top $top
setattr -unset src
setattr -mod -unset src
write_rtlil $work/$side.il
EOF
  timeout "$limit" yosys -q -l "$work/$side.log" "$work/$side.ys" > "$work/$side.out" 2>&1
}
echo "equiv: comparing $top in $(basename "$mutated") with the original as synthesis reads them"
start=$(date +%s)
if ! grep -Eq "^[[:space:]]*module[[:space:]]+$top([^[:alnum:]_]|\$)" "$mutated"; then
  echo "equiv: $(basename "$mutated") does not hold module $top, so the netlists are not compared"
elif write_netlist gold "$gold_sources" && write_netlist gate "$gate_sources"; then
  if [ -s "$work/gold.il" ] && cmp -s "$work/gold.il" "$work/gate.il"; then
    echo "equiv: proven in $(($(date +%s) - start)) s, the elaborated netlists are the same"
    exit 0
  fi
  echo "equiv: the elaborated netlists differ, see $work/gold.il and $work/gate.il"
else
  echo "equiv: a netlist could not be written, see $work/gold.log and $work/gate.log"
fi

# Cut at the registers, which keep their names, and prove each module as one partition.
# The default partitioning makes thousands of small proofs, so every module is collected
# into one partition, which the SAT strategy proves by induction within its time limit.
cat > "$work/mutant.eqy" << EOF
[gold]
read_slang -DSYNTHESIS -I $rtl_dir$gold_sources --top $top
prep -top $top
async2sync

[gate]
read_slang -DSYNTHESIS -I $rtl_dir$gate_sources --top $top
prep -top $top
async2sync

[collect *]
group *

[strategy induction]
use sat
depth 1
timeout $step_limit
EOF

echo "equiv: proving $top in $(basename "$mutated") equal to the original, at most $limit s"
start=$(date +%s)
status=0
(cd "$work" && timeout "$limit" "$eqy" -f -j 1 -d eqy mutant.eqy) > "$work/eqy.log" 2>&1 || status=$?
seconds=$(($(date +%s) - start))
grep -E "Proved equivalence|Could not prove|Skipping" "$work/eqy.log" | sed 's/^.*\] run: /equiv: /' || true
if [ "$status" -eq 0 ] && [ -f "$work/eqy/PASS" ]; then
  echo "equiv: proven in $seconds s"
  exit 0
elif [ "$status" -eq 124 ]; then
  echo "equiv: no answer within $limit s, see $work/eqy.log"
else
  echo "equiv: not proven (exit $status, $seconds s), see $work/eqy.log"
fi

# Prove the whole unit in one pass of the same equivalence engine, without the partitioning,
# which took the whole limit on the larger units. Signals are matched by name, the
# combinational ones proved by SAT and the registers by induction.
cat > "$work/whole.ys" << EOF
read_slang -DSYNTHESIS -I $rtl_dir$gold_sources --top $top
prep -top $top
async2sync
flatten
rename $top gold
design -stash gold
read_slang -DSYNTHESIS -I $rtl_dir$gate_sources --top $top
prep -top $top
async2sync
flatten
rename $top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
EOF
echo "equiv: proving $top in one pass, at most $limit s"
start=$(date +%s)
status=0
(cd "$work" && timeout "$limit" yosys -q -l whole.log whole.ys) > "$work/whole.out" 2>&1 || status=$?
seconds=$(($(date +%s) - start))
if [ "$status" -eq 0 ] && grep -q 'Found [0-9]* \$equiv cells in equiv' "$work/whole.log"; then
  echo "equiv: proven in one pass in $seconds s"
elif [ "$status" -eq 124 ]; then
  echo "equiv: FAIL: no answer within $limit s, see $work/eqy.log and $work/whole.log"
  exit 1
else
  echo "equiv: FAIL: not proven (exit $status, $seconds s), see $work/eqy.log and $work/whole.log"
  exit 1
fi
