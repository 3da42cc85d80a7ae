#!/usr/bin/env bash
# Formal proofs and their simulator runs

set -u

# Take the proof jobs (FILE.sby:TASK) and then pairs of simulator run name and command
jobs="$1"
shift
out="${FORMAL_OUT:?FORMAL_OUT is not set}"
sby="${SBY:-sby}"
parallel="${FORMAL_PARALLEL:-$(nproc 2>/dev/null || echo 2)}"
here="$(cd "$(dirname "$0")" && pwd)"
passed=0
failed=0
names=()
declare -A sim_commands=()

if ! [[ "$parallel" =~ ^[1-9][0-9]*$ ]]; then
  echo "formal: FORMAL_PARALLEL must be a positive number, not '${parallel}'"
  exit 1
fi

mkdir -p "$out"

# Run one proof and take only PASS from its status file
# Each proof gets one job slot of its own and no make jobserver, so that the basecase and the
# induction of a proof run one after the other and the step never uses more than the pool.
run_proof() {
  local name=$1 file=$2 task=$3 start code status seconds
  start=$(date +%s)
  (cd "$here" && env -u MAKEFLAGS -u MFLAGS "$sby" -j 1 -f -d "$out/$name" "$file" "$task") \
    > "$out/$name.log" 2>&1
  code=$?
  status=$(awk 'NR == 1 {print $1}' "$out/$name/status" 2>/dev/null)
  seconds=$(($(date +%s) - start))
  if [ "$code" -eq 0 ] && [ "$status" = PASS ]; then
    echo "PASS ${name} (${seconds} s)" > "$out/$name.result"
  else
    grep -E "failed assertion|summary:.*(FAIL|UNKNOWN|ERROR)|Unreached cover|ERROR" "$out/$name.log" | head -n 10
    echo "FAIL ${name} (status ${status:-none}, exit ${code}, ${seconds} s, see $out/$name.log)" \
      > "$out/$name.result"
  fi
  echo "formal: $(cat "$out/$name.result")"
}

# Run one simulator run, which passes on exit 0 with its END line
run_sim() {
  local name=$1 command=$2 start code seconds
  start=$(date +%s)
  (cd "$out" && eval "$command") > "$out/$name.log" 2>&1
  code=$?
  seconds=$(($(date +%s) - start))
  if [ "$code" -eq 0 ] && grep -q "^END " "$out/$name.log"; then
    echo "PASS ${name}: $(grep "^END " "$out/$name.log" | head -n 1) (${seconds} s)" > "$out/$name.result"
  else
    grep -E "ERROR|[Ee]rror" "$out/$name.log" | sort | uniq -c | head -n 10
    echo "FAIL ${name} (exit ${code}, ${seconds} s, see $out/$name.log)" > "$out/$name.result"
  fi
  echo "formal: $(cat "$out/$name.result")"
}

# Queue the proofs in the order given, longest first, and the simulator runs behind them
queue=()
for job in $jobs; do
  file="${job%%:*}"
  queue+=("proof ${file%.sby}_${job##*:} ${file} ${job##*:}")
done
while [ $# -ge 2 ]; do
  sim_commands["sim_$1"]="$2"
  queue+=("sim sim_$1")
  shift 2
done

# Run the queue, as many at a time as the pool allows
echo "formal: ${#queue[@]} jobs, ${parallel} at a time"
start=$(date +%s)
running=0
for item in "${queue[@]}"; do
  read -r kind name file task <<< "$item"
  names+=("$name")
  rm -f "$out/$name.result"
  echo "formal: ${name} running"
  if [ "$kind" = proof ]; then
    run_proof "$name" "$file" "$task" &
  else
    run_sim "$name" "${sim_commands[$name]}" &
  fi
  running=$((running + 1))
  if [ "$running" -ge "$parallel" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

echo "formal: summary"
for name in "${names[@]}"; do
  line=$(cat "$out/$name.result" 2>/dev/null || echo "FAIL ${name} (no result)")
  case $line in
    PASS*) passed=$((passed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
  echo "  ${line}"
done
echo "formal: ${passed} passed, ${failed} failed in $(($(date +%s) - start)) s"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
