#!/usr/bin/env bash
# Parallel test run
set -uo pipefail

dv_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
binary=""
second=""
logs=""
jobs=1
coverage=""
limit=600
known=""
while getopts "b:s:l:j:c:t:k:" option; do
  case $option in
    b) binary=$OPTARG ;;
    s) second=$OPTARG ;;
    l) logs=$OPTARG ;;
    j) jobs=$OPTARG ;;
    c) coverage=$OPTARG ;;
    t) limit=$OPTARG ;;
    k) known=$OPTARG ;;
    *) echo "run_tests: unknown option"; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
if [ -z "$logs" ] || [ $# -eq 0 ]; then
  echo "usage: run_tests.sh [-b BINARY] [-s SECOND_BINARY] -l LOGS [-j JOBS] [-c COVERAGE] [-t SECONDS]" \
    "name:seed|second:name:seed|make:TARGET..."
  exit 2
fi
[[ $jobs =~ ^[1-9][0-9]*$ ]] || jobs=1

mkdir -p "$logs"
rm -f "$logs"/*.verdict "$logs/passed.txt" "$logs/known.txt"
if [ -n "$coverage" ]; then
  mkdir -p "$coverage"
  rm -f "$coverage"/*.dat
fi

# Name an entry's log and verdict
label_of() {
  local entry=$1 rest
  case $entry in
    make:*) echo "${entry#make:}" ;;
    second:*)
      rest=${entry#second:}
      echo "${rest%%:*}.second"
      ;;
    *) echo "${entry%%:*}" ;;
  esac
}

# Run one entry and leave its verdict beside its log
run_entry() {
  local entry=$1 name seed log status start verdict label where="" program=$binary
  start=$(date +%s)
  label=$(label_of "$entry")
  log=$logs/$label.log
  if [[ $entry == second:* ]]; then
    entry=${entry#second:}
    program=$second
    where=" on the second simulator"
  fi
  if [[ $entry == make:* ]]; then
    name=${entry#make:}
    echo "Running $name"

    # Time out the make call with all that it started
    timeout "$limit" make --no-print-directory -C "$dv_dir" "$name" > "$log" 2>&1
    status=$?
    if [ "$status" -eq 0 ]; then
      verdict="PASS $name"
    else
      verdict="FAIL $name (exit $status, see $log)"
    fi
  else
    name=${entry%%:*}
    seed=${entry##*:}
    echo "Running $name with seed $seed$where"
    if [ -z "$program" ] || [ ! -x "$program" ]; then
      verdict="FAIL $name$where (testbench not built)"
    else
      local extra=()
      [ -n "$coverage" ] && [ -z "$where" ] && extra=(--coverage-file "$coverage/$name.dat")

      # Keep the test in this process group, so that stopping the run stops it too
      timeout --foreground "$limit" "$program" --test "$name" --seed "$seed" "${extra[@]}" > "$log" 2>&1
      status=$?
      if [ "$status" -eq 0 ] && grep -q "^PASS $name" "$log"; then
        verdict="$(grep "^PASS $name" "$log" | tail -n 1)$where"
      else
        grep -E "^(ERROR|%Error)" "$log" | head -n 10
        verdict=$(grep -E "^FAIL" "$log" | tail -n 1)
        [ -n "$verdict" ] && verdict="$verdict$where"
        [ "$status" -eq 124 ] && verdict="FAIL $name$where (timed out after $limit s, see $log)"
        [ -n "$verdict" ] || verdict="FAIL $name$where (no verdict, exit $status, see $log)"
      fi
    fi
  fi
  echo "$verdict"
  echo "$label $(( $(date +%s) - start )) s: $verdict" > "$logs/$label.verdict"
}

# Keep at most JOBS entries running
running=0
for entry in "$@"; do
  run_entry "$entry" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

# Count the verdicts, a missing one as a failure
# A known failure of the README's known issues is reported but not counted as failed
pass=0
fail=0
known_count=0
for entry in "$@"; do
  label=$(label_of "$entry")
  if grep -q "^$label [0-9]* s: PASS" "$logs/$label.verdict" 2> /dev/null; then
    pass=$((pass + 1))
    echo "$label" >> "$logs/passed.txt"
  elif [[ " $known " == *" ${label%.second} "* ]] && [ -f "$logs/$label.verdict" ]; then
    known_count=$((known_count + 1))
    echo "$label" >> "$logs/known.txt"
    echo "KNOWN FAIL $label (a known issue of the README)"
  else
    fail=$((fail + 1))
    [ -f "$logs/$label.verdict" ] || echo "FAIL $label (no verdict)"
  fi
done
touch "$logs/passed.txt" "$logs/known.txt"

# Print the run times, longest first
echo "Run times:"
for entry in "$@"; do
  label=$(label_of "$entry")
  [ -f "$logs/$label.verdict" ] && cut -d: -f1 "$logs/$label.verdict"
done | sort -k2 -n -r | sed 's/^/  /'
echo "$known_count known failures"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
