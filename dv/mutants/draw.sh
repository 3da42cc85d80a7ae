#!/usr/bin/env bash
# Mutant draw
set -euo pipefail

usage() {
  echo "usage: $0 -n COUNT -s SEED [-t TEST] [-o TABLE] [-c REF] FILE[:TEST]..." >&2
  echo "  -c REF  draw only the lines that git diff REF adds or changes in each file" >&2
  exit 2
}

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
count=""
seed=""
default_test=""
table="$root/dv/mutants/mutants.tsv"
changed_since=""
while getopts "n:s:t:o:c:" option; do
  case $option in
    n) count=$OPTARG ;;
    s) seed=$OPTARG ;;
    t) default_test=$OPTARG ;;
    o) table=$OPTARG ;;
    c) changed_since=$OPTARG ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))
[ -n "$count" ] && [ -n "$seed" ] && [ $# -gt 0 ] || usage

programs="python3 shuf"
[ -z "$changed_since" ] || programs="$programs git"
for program in $programs; do
  command -v "$program" > /dev/null || { echo "draw: FAIL: $program is not installed" >&2; exit 1; }
done

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Check the files and note each one's test
: > "$work/files"
for argument in "$@"; do
  file=${argument%%:*}
  test=$default_test
  if [ "$argument" != "$file" ]; then
    test=${argument#*:}
  fi
  [ -n "$test" ] || { echo "draw: FAIL: no test named for $file" >&2; exit 1; }
  [ -f "$root/$file" ] || { echo "draw: FAIL: $file is not a file under the repository" >&2; exit 1; }
  printf '%s\t%s\n' "$file" "$test" >> "$work/files"
done

# Check the diff base
if [ -n "$changed_since" ]; then
  git -C "$root" rev-parse --verify -q "$changed_since^{commit}" > /dev/null \
    || { echo "draw: FAIL: $changed_since is not a commit" >&2; exit 1; }
fi

# Start a new table with its header
if [ ! -f "$table" ]; then
  {
    echo "# Deliberate test bugs. Each row is one RTL line changed on purpose to check that a test"
    echo "# catches it. run.sh applies a row to a copy of rtl/ under build/mutants/, never to rtl/."
    echo "# Rows are only added; a row leaves only when it does not build or its line is gone."
    printf 'id\tfile\tline\told\tnew\tclass\ttest\n'
  } > "$table"
  echo "draw: started $table"
fi

export MUTANT_ROOT=$root MUTANT_TABLE=$table MUTANT_SEED=$seed MUTANT_WORK=$work
export MUTANT_CHANGED_SINCE=$changed_since
export PYTHONDONTWRITEBYTECODE=1

# List the lines that can take a fault, by class
python3 - << 'EOF'
import os
import re
import subprocess
import sys

root = os.environ["MUTANT_ROOT"]
work = os.environ["MUTANT_WORK"]
table = os.environ["MUTANT_TABLE"]
base = os.environ["MUTANT_CHANGED_SINCE"]
sys.path.insert(0, os.path.join(root, "dv", "mutants"))
from operators import file_lines, line_class

# Skip lines that the table already holds
taken = set()
with open(table) as handle:
    for row in handle:
        fields = row.rstrip("\n").split("\t")
        if len(fields) == 7 and not row.startswith("#") and fields[0] != "id":
            taken.add((fields[1], fields[2]))


def changed_lines(name, base):
    """New-side numbers of the lines that git diff adds or changes in one file."""
    diff = subprocess.run(["git", "-C", root, "diff", "-U0", "--no-color", base, "--", name],
                          check=True, capture_output=True, text=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        first = int(match[1])
        length = 1 if match[2] is None else int(match[2])
        numbers.update(range(first, first + length))
    return numbers


# Pool the lines by class, only the changed ones when a diff base is given
pools = {"control": [], "data": []}
changed_in = {}
changed = 0
with open(os.path.join(work, "files")) as handle:
    for entry in handle:
        name, test = entry.rstrip("\n").split("\t")
        if base:
            changed_in[name] = changed_lines(name, base)
            changed += len(changed_in[name])
        with open(os.path.join(root, name)) as source:
            lines = source.read().split("\n")
        for number in file_lines(lines):
            text = lines[number - 1]
            if (name, str(number)) in taken or "\t" in text:
                continue
            if base and number not in changed_in[name]:
                continue
            pools[line_class(text)].append(f"{name}\t{number}\t{test}")

if base:
    print(f"draw: {changed} lines added or changed since {base}")
for kind, lines in pools.items():
    with open(os.path.join(work, f"pool.{kind}"), "w") as handle:
        handle.write("".join(line + "\n" for line in lines))
    print(f"draw: {len(lines)} {kind} lines to draw from")
EOF

# Draw the lines with shuf, half of them control
seeded_bytes() {
  python3 -c 'import random, sys; sys.stdout.buffer.write(random.Random(sys.argv[1]).randbytes(1 << 20))' "$1"
}
control_count=$(((count + 1) / 2))
data_count=$((count / 2))
for kind in control data; do
  wanted=$control_count
  [ "$kind" = data ] && wanted=$data_count
  available=$(wc -l < "$work/pool.$kind")
  if [ "$available" -lt "$wanted" ]; then
    echo "draw: FAIL: $wanted $kind lines wanted, $available available" >&2
    exit 1
  fi
  shuf -n "$wanted" --random-source=<(seeded_bytes "$seed-$kind") "$work/pool.$kind" \
    | sed "s/\$/\t$kind/" >> "$work/drawn"
done

# Pick each line's fault and append the rows
python3 - << 'EOF'
import os
import random
import re
import sys

root = os.environ["MUTANT_ROOT"]
work = os.environ["MUTANT_WORK"]
table = os.environ["MUTANT_TABLE"]
seed = os.environ["MUTANT_SEED"]
sys.path.insert(0, os.path.join(root, "dv", "mutants"))
from operators import mutate

# Take ids above every id ever drawn, including rows taken out since
numbers = [0]
with open(table) as handle:
    lines = handle.read().split("\n")
for row in lines:
    match = re.match(r"^M(\d+)\t", row) or re.match(r"^# Highest id drawn: M(\d+)$", row)
    if match:
        numbers.append(int(match[1]))
next_id = max(numbers) + 1

rows = []
with open(os.path.join(work, "drawn")) as handle:
    for entry in handle:
        name, number, test, kind = entry.rstrip("\n").split("\t")
        with open(os.path.join(root, name)) as source:
            text = source.read().split("\n")[int(number) - 1]
        chooser = random.Random(f"{seed}:{name}:{number}")
        operator, old, new = mutate(text, chooser)
        rows.append(f"M{next_id:03d}\t{name}\t{number}\t{old}\t{new}\t{kind}\t{test}")
        print(f"draw: M{next_id:03d} {name}:{number} {operator} ({kind}, {test})")
        next_id += 1

# Append the rows and keep the highest id in the header
marker = f"# Highest id drawn: M{next_id - 1:03d}"
lines = [line for line in lines if not line.startswith("# Highest id drawn: ")]
header_end = next(index for index, line in enumerate(lines) if line.startswith("id\t"))
lines.insert(header_end, marker)
if lines and lines[-1] == "":
    lines.pop()
with open(table, "w") as handle:
    handle.write("\n".join(lines + rows) + "\n")
print(f"draw: {len(rows)} rows added to {table}")
EOF
