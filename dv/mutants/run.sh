#!/usr/bin/env bash
# Mutant run
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
table=${1:-$root/dv/mutants/mutants.tsv}
waivers=${MUTANT_WAIVERS:-$root/dv/mutants/waived.tsv}
equivalents=${MUTANT_EQUIVALENTS:-$root/dv/mutants/equivalent.tsv}
dv_dir=${MUTANT_DV_DIR:-$root/dv}
out=${MUTANT_OUT:-$root/build/mutants}
cores=$(nproc 2>/dev/null || echo 2)
formal_cores=${MUTANT_FORMAL_CORES:-3}
jobs=${MUTANT_JOBS:-$(( cores > formal_cores + 1 ? cores - formal_cores : 1 ))}
threads=${MUTANT_THREADS:-1}
build_timeout=${MUTANT_BUILD_TIMEOUT:-900}
run_timeout=${MUTANT_RUN_TIMEOUT:-600}
max_waived=2
start=$(date +%s)

log() {
  printf '[mutants %5ss] %s\n' "$(( $(date +%s) - start ))" "$*"
}

die() {
  log "FAIL: $*"
  exit 1
}

for program in make python3 timeout cp; do
  command -v "$program" > /dev/null || die "$program is not installed"
done
[ -f "$table" ] || die "no mutant table at $table"
[ -f "$dv_dir/Makefile" ] || die "no testbench makefile in $dv_dir"
[[ $jobs =~ ^[1-9][0-9]*$ ]] || die "MUTANT_JOBS must be a positive number, not $jobs"
[[ $threads =~ ^[1-9][0-9]*$ ]] || die "MUTANT_THREADS must be a positive number, not $threads"
mkdir -p "$out"
out=$(cd "$out" && pwd)
dv_dir=$(cd "$dv_dir" && pwd)

# Keep compiler caches in the build folder, since HOME may be empty
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$root}
export CCACHE_NOHASHDIR=1
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache
fi
unset MAKEFLAGS MFLAGS MAKELEVEL

# Run only a table that version control holds as committed
if git -C "$root" rev-parse --is-inside-work-tree > /dev/null 2>&1; then
  if git -C "$root" ls-files --error-unmatch "$table" > /dev/null 2>&1; then
    if ! git -C "$root" diff --quiet HEAD -- "$table"; then
      die "$table has changes that are not committed; commit the table before a run"
    fi
  elif ! git -C "$root" check-ignore -q "$table"; then
    die "$table is not committed; commit the table before a run"
  else
    log "note: $table is a scratch table in an ignored folder"
  fi
fi

# Read and check the table
rows="$out/rows.tsv"
python3 - "$table" "$waivers" "$root" "$max_waived" > "$rows" << 'EOF' || die "the table or the waivers cannot be read"
import os
import sys

table, waivers, root, max_waived = sys.argv[1], sys.argv[2], sys.argv[3], int(sys.argv[4])
header = ["id", "file", "line", "old", "new", "class", "test"]
seen = set()
rows = []
with open(table) as handle:
    lines = handle.read().split("\n")
if lines and lines[-1] == "":
    lines.pop()
body = [line for line in lines if not line.startswith("#")]
if not body or body[0].split("\t") != header:
    sys.exit(f"{table}: the column line must read " + " ".join(header))
for number, line in enumerate(lines, 1):
    if line.startswith("#") or line.split("\t") == header:
        continue
    fields = line.split("\t")
    if len(fields) != 7:
        sys.exit(f"{table}:{number}: {len(fields)} columns, 7 wanted")
    ident, name, line_number, old, new, kind, test = fields
    if ident in seen:
        sys.exit(f"{table}:{number}: id {ident} is used twice")
    seen.add(ident)
    if not line_number.isdigit() or kind not in ("control", "data") or not old or not new or not test:
        sys.exit(f"{table}:{number}: row cannot be read")
    if old == new:
        sys.exit(f"{table}:{number}: old and new text are the same")
    rows.append(ident)

# Waived survivors, each with a reason
waived = {}
if os.path.exists(waivers):
    with open(waivers) as handle:
        for number, line in enumerate(handle.read().splitlines(), 1):
            if not line or line.startswith("#") or line.startswith("id\t"):
                continue
            fields = line.split("\t")
            if len(fields) != 2 or not fields[1].strip():
                sys.exit(f"{waivers}:{number}: a waiver needs an id and a reason")
            if fields[0] not in seen:
                sys.exit(f"{waivers}:{number}: {fields[0]} is not in the table")
            waived[fields[0]] = fields[1]
if len(waived) > max_waived:
    sys.exit(f"{waivers}: {len(waived)} waivers, at most {max_waived} allowed")
for line in lines:
    fields = line.split("\t")
    if len(fields) == 7 and fields[0] in rows:
        print("\t".join(fields + ["waived" if fields[0] in waived else "open"]))
EOF
total=$(wc -l < "$rows")
[ "$total" -gt 0 ] || die "the table has no rows"
log "$total mutants, $jobs at a time with $threads build threads each"

# Apply one row to a copy of the design
apply_row() {
  local file=$1 line=$2 old=$3 new=$4
  python3 - "$file" "$line" "$old" "$new" << 'EOF'
import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as handle:
    lines = handle.read().split("\n")


def code(text):
    return text.split("//", 1)[0].strip()


def spaced(text):
    return " ".join(text.split())


# The formatter realigns a line when a neighbour changes, so the row's own line is compared
# with its spacing collapsed. A line found elsewhere must match exactly and only once.
place = number - 1
if not (0 <= place < len(lines) and spaced(code(lines[place])) == spaced(old)):
    matches = [index for index, text in enumerate(lines) if code(text) == old]
    if len(matches) != 1:
        print(f"line {number} no longer reads: {old}")
        sys.exit(3)
    place = matches[0]
    print(f"line moved from {number} to {place + 1}")
text = lines[place]
indent = text[:len(text) - len(text.lstrip())]
comment = text.split("//", 1)[1] if "//" in text else None
lines[place] = indent + new + (" //" + comment if comment is not None else "")
with open(path, "w") as handle:
    handle.write("\n".join(lines))
print(f"applied at line {place + 1}: {new}")
EOF
}

# Name the build that a test needs: a unit testbench of its own, or the harness
build_of() {
  case $1 in
    unit-*) echo "$1" ;;
    *) echo harness ;;
  esac
}

# Build what one test needs from one copy of the design, into the given folder, reusing the
# objects of the unchanged design's build when one is given
build_case() {
  local rtl=$1 work=$2 test=$3 build_threads=$4 reuse=$5
  timeout "$build_timeout" make --no-print-directory -C "$dv_dir" mutant-build \
    TEST="$test" RTL_DIR="$rtl" WORK_DIR="$work" JOBS="$build_threads" BASE_WORK="$reuse"
}

# Run one test on a build and give its verdict
run_test() {
  local rtl=$1 work=$2 test=$3 log=$4 status
  set +e
  timeout "$run_timeout" make --no-print-directory -C "$dv_dir" mutant-run \
    TEST="$test" RTL_DIR="$rtl" WORK_DIR="$work" > "$log" 2>&1
  status=$?
  set -e
  case $status in
    0) echo "survived" ;;
    124 | 137) echo "timeout" ;;
    *) echo "killed" ;;
  esac
}

# Build and run one test on one copy; the result goes to the folder's status file
run_case() {
  local ident=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir="$out/$ident" status
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$dir/rtl"

  if [ "$file" != "-" ]; then
    set +e
    apply_row "$dir/$file" "$line" "$old" "$new" > "$dir/apply.log" 2>&1
    status=$?
    set -e
    if [ "$status" -ne 0 ]; then
      echo "gone" > "$dir/status"
      return
    fi
    if cmp -s "$root/$file" "$dir/$file"; then
      echo "gone" > "$dir/status"
      return
    fi
  fi

  set +e
  build_case "$dir/rtl" "$dir/work" "$test" "$threads" "$base/$(build_of "$test")" \
    > "$dir/build.log" 2>&1
  status=$?
  set -e
  if [ "$status" -ne 0 ]; then
    echo "nobuild" > "$dir/status"
    return
  fi
  run_test "$dir/rtl" "$dir/work" "$test" "$dir/run.log" > "$dir/status"

  # Drop the objects of a killed mutant, which take about 200 MB a row
  if [ "$(cat "$dir/status")" = killed ]; then
    rm -rf "$dir/work/obj"
  fi
}

# Wait while the given number of cases run. The running jobs are counted each time, because a
# count kept by the loop let one case too many start.
wait_for_slot() {
  while [ "$(jobs -rp | wc -l)" -ge "$1" ]; do
    wait -n || true
  done
}

# Build the unchanged design once for each kind of build that the named tests need
cut -f7 "$rows" | sort -u > "$out/tests.txt"
while read -r test; do build_of "$test"; done < "$out/tests.txt" | sort -u > "$out/builds.txt"
base="$out/base"
rm -rf "$base" "$out"/base-* "$out/done.txt"
mkdir -p "$base"
cp -r "$root/rtl" "$base/rtl"
log "building the unchanged design: $(paste -sd ' ' "$out/builds.txt")"
while read -r build; do
  (
    build_threads=1
    [ "$build" = harness ] && build_threads=$(( jobs * threads ))
    set +e
    build_case "$base/rtl" "$base/$build" "$build" "$build_threads" "" > "$base/$build.log" 2>&1
    echo $? > "$base/$build.status"
  ) &
done < "$out/builds.txt"
wait || true
while read -r build; do
  if [ "$(cat "$base/$build.status")" -ne 0 ]; then
    die "$build of the unchanged design does not build, so no mutant can be judged, see $base/$build.log"
  fi
  log "built $build of the unchanged design"
done < "$out/builds.txt"

# Read the rows into tables by id
declare -A row_file=() row_line=() row_old=() row_new=() row_kind=() row_test=() row_weight=()
pending=()
while IFS=$'\t' read -r ident file line old new kind test waived; do
  row_file[$ident]=$file
  row_line[$ident]=$line
  row_old[$ident]=$old
  row_new[$ident]=$new
  row_kind[$ident]=$kind
  row_test[$ident]=$test
  row_weight[$ident]=0
  [ "$(build_of "$test")" = harness ] && row_weight[$ident]=1000000
  pending+=("$ident")
done < "$rows"

# Start the baseline of every named test on the unchanged design, then the rows. The rows
# whose test ran longest in its baseline start first, and a test whose baseline is still
# running counts as slow. Harness builds start ahead of the unit testbenches.
log "running $(wc -l < "$out/tests.txt") baselines and $total mutants"
rows_start=$(date +%s)
while read -r test; do
  mkdir -p "$out/base-$test"
  (
    test_start=$(date +%s)
    result=$(run_test "$base/rtl" "$base/$(build_of "$test")" "$test" "$out/base-$test/run.log")
    echo "$result" > "$out/base-$test/status"
    echo $(( $(date +%s) - test_start )) > "$out/base-$test/seconds"
    [ "$result" = survived ] && result=passes
    log "baseline $test $result on the unchanged design in $(cat "$out/base-$test/seconds") s"
  ) &
  wait_for_slot "$jobs"
done < "$out/tests.txt"

while ((${#pending[@]})); do
  wait_for_slot "$jobs"
  best=""
  best_weight=-1
  for index in "${!pending[@]}"; do
    ident=${pending[$index]}
    seconds=100000
    if [ -f "$out/base-${row_test[$ident]}/seconds" ]; then
      read -r seconds < "$out/base-${row_test[$ident]}/seconds"
    fi
    weight=$(( row_weight[$ident] + seconds ))
    if [ "$weight" -gt "$best_weight" ]; then
      best=$index
      best_weight=$weight
    fi
  done
  ident=${pending[$best]}
  unset "pending[$best]"
  (
    test=${row_test[$ident]}
    case_start=$(date +%s)
    run_case "$ident" "${row_file[$ident]}" "${row_line[$ident]}" "${row_old[$ident]}" \
      "${row_new[$ident]}" "$test"
    echo $(( $(date +%s) - case_start )) > "$out/$ident/seconds"
    echo "$ident" >> "$out/done.txt"
    log "$ident: $(cat "$out/$ident/status"), $test, ${row_file[$ident]}:${row_line[$ident]}" \
      "${row_kind[$ident]}, $(cat "$out/$ident/seconds") s ($(wc -l < "$out/done.txt") of $total)"
  ) &
done
wait || true
slowest=$(cut -f1 "$rows" | while read -r ident; do
  printf '%s %s\n' "$(cat "$out/$ident/seconds" 2>/dev/null || echo 0)" "$ident"
done | sort -rn | head -n 5 | awk '{ printf "%s%s %s s", (NR > 1 ? ", " : ""), $2, $1 }')
log "rows done in $(( $(date +%s) - rows_start )) s, the slowest $slowest"

# Check that each named test passes on the unchanged design
base_failed=0
while read -r test; do
  result=$(cat "$out/base-$test/status" 2>/dev/null || echo missing)
  if [ "$result" != survived ]; then
    log "baseline $test: $result on the unchanged design, see $out/base-$test"
    base_failed=1
  fi
done < "$out/tests.txt"
if [ "$base_failed" -ne 0 ]; then
  die "a named test does not pass on the unchanged design, so its mutants cannot be judged"
fi

# Sum up
# Survivors that a proof of equivalence must clear, by id: top module and reason
declare -A equivalent_top=()
if [ -f "$equivalents" ]; then
  while IFS=$'\t' read -r ident top reason; do
    case $ident in "" | "#"* | id) continue ;; esac
    [ -n "$top" ] && [ -n "$reason" ] || die "$equivalents: $ident needs a top module and a reason"
    equivalent_top[$ident]=$top
  done < "$equivalents"
fi

# Prove one survivor equal to the design. A top of the form proof:FILE.sby names a miter proof
# in dv/formal for a mutant whose change only shows in its unit's context, which the
# equivalence checker cannot see; any other top goes to equiv.sh.
prove_equivalent() {
  local ident=$1 file=$2 top=$3 proof
  if [[ $top == proof:* ]]; then
    proof=${top#proof:}
    [ -f "$root/dv/formal/$proof" ] || { echo "no proof $proof" > "$out/$ident/equiv.log"; return 1; }
    (cd "$root/dv/formal" && timeout 600 sby -f -d "$out/$ident/proof" "$proof") > "$out/$ident/equiv.log" 2>&1 \
      && grep -q "^PASS" "$out/$ident/proof/status"
    return
  fi
  bash "$root/dv/mutants/equiv.sh" "$root/rtl" "$root/$file" "$out/$ident/$file" "$top" \
    "$out/$ident/equiv" > "$out/$ident/equiv.log" 2>&1
}

killed=0
survived=0
proven=0
waived_count=0
nobuild=0
gone=0
timeouts=0
failed=0
while IFS=$'\t' read -r ident file line old new kind test waived; do
  result=$(cat "$out/$ident/status" 2>/dev/null || echo missing)
  case $result in
    killed) killed=$((killed + 1)) ;;
    survived)
      if [ "$waived" = waived ]; then
        waived_count=$((waived_count + 1))
        log "$ident survived, waived"
      elif [ -n "${equivalent_top[$ident]:-}" ]; then
        if prove_equivalent "$ident" "$file" "${equivalent_top[$ident]}"; then
          proven=$((proven + 1))
          log "$ident survived, proven equivalent to the design"
        else
          survived=$((survived + 1))
          failed=1
          log "SURVIVOR $ident $file:$line by $test, equivalence not proven, see $out/$ident/equiv.log"
        fi
      else
        survived=$((survived + 1))
        failed=1
        log "SURVIVOR $ident $file:$line by $test: $old -> $new"
      fi
      ;;
    nobuild) nobuild=$((nobuild + 1)); failed=1; log "NO BUILD $ident, see $out/$ident/build.log" ;;
    gone) gone=$((gone + 1)); failed=1; log "LINE GONE $ident $file:$line" ;;
    timeout) timeouts=$((timeouts + 1)); failed=1; log "TIME-OUT $ident, not a kill" ;;
    *) failed=1; log "NO RESULT $ident" ;;
  esac
done < "$rows"

log "$killed killed, $survived survived, $proven proven equivalent, $waived_count waived, $nobuild no build, $gone line gone, $timeouts timed out, of $total"
if [ "$failed" -ne 0 ]; then
  die "every mutant must be killed, waived with a reason, or taken out of the table because it does not build or its line is gone"
fi
log "pass in $(( $(date +%s) - start )) s"
