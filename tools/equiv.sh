#!/usr/bin/env bash
# Equivalence of one routed unit with its RTL

set -u

for name in EQUIV_TOP EQUIV_FILELIST EQUIV_NETLIST EQUIV_STAGES EQUIV_OUT EQUIV_WALL EQUIV_LIBS; do
  if [ -z "${!name:-}" ]; then
    echo "equiv: FAIL: $name is not set"
    exit 1
  fi
done
GATESYN=${GATESYN:-gatesyn}
EQCHECK=${EQCHECK:-eqcheck}
top=$EQUIV_TOP

# eqcheck refuses a path through a symbolic link and inputs in its own folder,
# so it runs in the real folder with every input copied one folder below.
out=$(realpath -m "$EQUIV_OUT")
for input in "$EQUIV_NETLIST" "$EQUIV_STAGES"; do
  if [ ! -e "$input" ]; then
    echo "equiv: FAIL: $top: $input is missing, run make pnr-$top first"
    exit 1
  fi
done
rm -rf "$out"
mkdir -p "$out/in" "$out/out"
cp "$EQUIV_NETLIST" "$out/in/net.v"
cp -r "$EQUIV_STAGES" "$out/in/stages"

# Write the reference with the macros as black boxes, declared by their models
echo "equiv: $top reference from the RTL"
boxes=()
for setting in ${EQUIV_PARAMS:-}; do
  boxes+=(-G "$setting")
done
for model in ${EQUIV_MODELS:-}; do
  boxes+=(--blackbox "$(basename "$model" .sv)")
done
if ! "$GATESYN" ref --top "$top" --ignore-assertions "${boxes[@]}" \
    --findings "$out/in/findings.txt" -o "$out/in/ref.v" -F "$EQUIV_FILELIST" ${EQUIV_MODELS:-} \
    > "$out/out/ref.log" 2>&1; then
  cat "$out/out/ref.log"
  echo "equiv: FAIL: $top: the reference was not written"
  exit 1
fi
if grep -q '^stop ' "$out/in/findings.txt"; then
  grep '^stop ' "$out/in/findings.txt"
  echo "equiv: FAIL: $top: the reference was stopped"
  exit 1
fi

# Let an x of the RTL take any value where the findings show one
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$out/in/findings.txt"; then
  golden_x=dont_care
  echo "equiv: $top has unknown values in the RTL, so they are compared as don't care:"
  grep -E '^(x|undriven|full_case|parallel_case) ' "$out/in/findings.txt"
fi

libs=""
for lib in $EQUIV_LIBS; do
  libs="$libs${libs:+, }'$lib'"
done
cat > "$out/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
threads: ${EQUIV_THREADS:-4}
budget_wall_s: $EQUIV_WALL
report_json: out/report.json
log_file: out/eqcheck.log
EOF

# Prove the routed netlist against the reference
echo "equiv: $top routed netlist against the RTL, at most $EQUIV_WALL s"
start=$(date +%s)
(cd "$out" && "$EQCHECK" --config job.yaml > out/run.log 2>&1)
status=$?
seconds=$(( $(date +%s) - start ))
grep -h 'Verdict' "$out/out/run.log" | tail -n 1
echo "{\"unit\": \"$top\", \"exit\": $status, \"seconds\": $seconds}" > "$out/result.json"
if [ "$status" -ne 0 ]; then
  tail -n 20 "$out/out/run.log"
  echo "equiv: FAIL: $top: eqcheck exited with $status after $seconds s"
  exit 1
fi
echo "equiv: $top pass in $seconds s"
