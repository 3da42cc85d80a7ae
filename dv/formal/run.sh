#!/usr/bin/env bash
# Formal proofs and their simulator runs

set -u

# Take the proof jobs (FILE.sby:TASK) and then pairs of simulator run name and command
jobs="$1"
shift
out="${FORMAL_OUT:?FORMAL_OUT is not set}"
sby="${SBY:-sby}"
parallel="${FORMAL_PARALLEL:-2}"
here="$(cd "$(dirname "$0")" && pwd)"
passed=0
failed=0
summary=()

mkdir -p "$out"

# Run one proof and take only PASS from its status file
run_proof() {
  local job=$1 file task name start code status seconds
  file="${job%%:*}"
  task="${job##*:}"
  name="${file%.sby}_${task}"
  start=$(date +%s)
  echo "formal: ${name} running"
  (cd "$here" && "$sby" -f -d "$out/$name" "$file" "$task") > "$out/$name.log" 2>&1
  code=$?
  status=$(awk 'NR == 1 {print $1}' "$out/$name/status" 2>/dev/null)
  seconds=$(($(date +%s) - start))
  if [ "$code" -eq 0 ] && [ "$status" = PASS ]; then
    echo "PASS ${name} (${seconds} s)" > "$out/$name.result"
  else
    grep -E "failed assertion|summary:.*(FAIL|UNKNOWN|ERROR)|Unreached cover|ERROR" "$out/$name.log" | head -n 10
    echo "FAIL ${name} (status ${status:-none}, exit ${code}, ${seconds} s, see $out/$name.log)" > "$out/$name.result"
  fi
  echo "formal: $(cat "$out/$name.result")"
}

# Run the proofs, a few at a time
running=0
for job in $jobs; do
  file="${job%%:*}"
  rm -f "$out/${file%.sby}_${job##*:}.result"
  run_proof "$job" &
  running=$((running + 1))
  if [ "$running" -ge "$parallel" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

for job in $jobs; do
  file="${job%%:*}"
  name="${file%.sby}_${job##*:}"
  line=$(cat "$out/$name.result" 2>/dev/null || echo "FAIL ${name} (no result)")
  case $line in
    PASS*) passed=$((passed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
  summary+=("$line")
done

# Run the same properties in the simulator
while [ $# -ge 2 ]; do
  name="sim_$1"
  command="$2"
  shift 2
  start=$(date +%s)
  echo "formal: ${name} running"
  (cd "$out" && eval "$command") > "$out/$name.log" 2>&1
  code=$?
  seconds=$(($(date +%s) - start))
  if [ "$code" -eq 0 ] && grep -q "^END " "$out/$name.log"; then
    passed=$((passed + 1))
    line="PASS ${name}: $(grep "^END " "$out/$name.log" | head -n 1) (${seconds} s)"
  else
    failed=$((failed + 1))
    grep -E "ERROR|[Ee]rror" "$out/$name.log" | sort | uniq -c | head -n 10
    line="FAIL ${name} (exit ${code}, ${seconds} s, see $out/$name.log)"
  fi
  echo "formal: ${line}"
  summary+=("$line")
done

echo "formal: summary"
for line in "${summary[@]}"; do
  echo "  ${line}"
done
echo "formal: ${passed} passed, ${failed} failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
