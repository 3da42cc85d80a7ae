#!/usr/bin/env python3
# Coverage check

import argparse
import os
import re
import sys
from collections import defaultdict

COVER_MACRO = re.compile(r"`FA_COVER\s*\(\s*(\w+)")
MODULE = re.compile(r"^\s*module\s+(\w+)", re.M)
PLAN_TEST = re.compile(r"^\s*\* - (t_\w+)\s*$")


def fail(message):
    print(f"coverage: FAIL: {message}")
    sys.exit(1)


def parse_key(key):
    fields = {}
    for part in key.split("\x01")[1:]:
        name, _, value = part.partition("\x02")
        fields[name] = value
    return fields


def read_data(path):
    points = defaultdict(int)
    with open(path, encoding="utf-8", errors="replace") as handle:
        lines = handle.read().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        fail(f"{path} is not a coverage data file")
    for number, line in enumerate(lines[1:], 2):
        if not line.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            fail(f"{path}:{number}: line cannot be read")
        points[match.group(1)] += int(match.group(2))
    return points


def span_lines(span, first):
    lines = set()
    for part in (span or str(first)).split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        if not low.isdigit() or (high and not high.isdigit()):
            fail(f"span {span} cannot be read")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_exclusions(path, rtl_dir):
    files, lines, covers = {}, [], {}
    with open(path, encoding="utf-8") as handle:
        rows = handle.read().splitlines()
    for number, row in enumerate(rows, 1):
        if not row.strip() or row.startswith("#"):
            continue
        fields = row.split("\t")
        if len(fields) != 4 or not fields[3].strip():
            fail(f"{path}:{number}: an exclusion needs a kind, a file, a target and a reason")
        kind, name, target, reason = fields
        if kind == "file":
            if not os.path.isfile(os.path.join(rtl_dir, name)):
                fail(f"{path}:{number}: {name} is not in the RTL")
            files[name] = reason
        elif kind == "line":
            lines.append((name, target.strip(), reason, number))
        elif kind == "cover":
            covers[(name, target)] = reason
        else:
            fail(f"{path}:{number}: unknown kind {kind}")
    return files, lines, covers


def code_of(text):
    return text.split("//", 1)[0].strip()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--passed", required=True, help="file with the names of the tests that passed")
    parser.add_argument("--known", help="file with the names of the known failures of the run")
    parser.add_argument("--limit", type=float, default=90.0)
    parser.add_argument("--report", required=True)
    args = parser.parse_args()

    rtl_dir = os.path.realpath(args.rtl)
    for path in (args.data, args.exclusions, args.plan, args.passed):
        if not os.path.isfile(path):
            fail(f"{path} is missing")
    points = read_data(args.data)
    if not points:
        fail(f"{args.data} holds no coverage points")
    excluded_files, excluded_lines, excluded_covers = read_exclusions(args.exclusions, rtl_dir)

    # Resolve line exclusions to line numbers by their text
    excluded_at = defaultdict(dict)
    for name, text, reason, number in excluded_lines:
        path = os.path.join(rtl_dir, name)
        if not os.path.isfile(path):
            fail(f"{args.exclusions}:{number}: {name} is not in the RTL")
        with open(path, encoding="utf-8") as handle:
            matches = [index for index, line in enumerate(handle.read().splitlines(), 1)
                       if code_of(line) == text]
        if len(matches) != 1:
            fail(f"{args.exclusions}:{number}: {len(matches)} lines of {name} read '{text}', one wanted")
        excluded_at[name][matches[0]] = reason

    # Sort the points of the RTL into lines, branches and cover points
    line_counts = defaultdict(int)
    branches = {}
    covers = defaultdict(int)
    skipped = defaultdict(int)
    for key, count in points.items():
        fields = parse_key(key)
        kind, source = fields.get("t"), fields.get("f", "")
        if kind is None or not source or not fields.get("l", "").isdigit():
            fail(f"point {key!r} cannot be read")
        real = os.path.realpath(source)
        if not real.startswith(rtl_dir + os.sep):
            continue
        name = os.path.relpath(real, rtl_dir)
        first = int(fields["l"])
        if kind == "user":
            page = fields.get("page", "")
            module = page.split("/", 1)[1] if "/" in page else ""
            # Drop the suffix that the simulator gives a module built with parameters
            # (fa_counter__N2000), since module names never hold a double underscore
            module = module.split("__", 1)[0]
            covers[(module, fields.get("o", ""))] += count
            continue
        if name in excluded_files:
            skipped[name] += 1
            continue
        if kind not in ("line", "branch"):
            fail(f"point of unknown type {kind} in {name}")
        spanned = span_lines(fields.get("S"), first)
        if any(line in excluded_at.get(name, {}) for line in spanned | {first}):
            skipped[name] += 1
            continue
        for line in spanned:
            line_counts[(name, line)] = max(line_counts[(name, line)], count)
        if kind == "branch":
            branches[(name, first, fields.get("o", ""), fields.get("n", ""))] = count

    if not line_counts or not branches:
        fail("no line or branch points of the RTL in the data")
    lines_hit = sum(1 for count in line_counts.values() if count > 0)
    branches_hit = sum(1 for count in branches.values() if count > 0)
    line_share = 100.0 * lines_hit / len(line_counts)
    branch_share = 100.0 * branches_hit / len(branches)

    # Name every cover point of the RTL from its source
    declared = set()
    for folder, _, names in os.walk(rtl_dir):
        for file_name in sorted(names):
            if not file_name.endswith((".sv", ".svh")):
                continue
            with open(os.path.join(folder, file_name), encoding="utf-8") as handle:
                text = handle.read()
            modules = MODULE.findall(text)
            for match in COVER_MACRO.finditer(text):
                if match.group(1) == "name":
                    continue
                if len(modules) != 1:
                    fail(f"{file_name}: cover point {match.group(1)} outside a single module")
                declared.add((modules[0], match.group(1)))
    if not declared:
        fail("no FA_COVER cover points found in the RTL")

    # Collect the tests of the plan and the tests that passed
    with open(args.plan, encoding="utf-8") as handle:
        planned = [m.group(1) for m in map(PLAN_TEST.match, handle.read().splitlines()) if m]
    if not planned:
        fail(f"no tests found in the table of {args.plan}")
    with open(args.passed, encoding="utf-8") as handle:
        passed = set(handle.read().split())
    known = set()
    if args.known:
        with open(args.known, encoding="utf-8") as handle:
            known = set(handle.read().split())

    # Report
    failures = []
    out = []
    out.append(f"Lines    {lines_hit} of {len(line_counts)} ({line_share:.1f}%), limit {args.limit:.0f}%")
    out.append(f"Branches {branches_hit} of {len(branches)} ({branch_share:.1f}%), limit {args.limit:.0f}%")
    if line_share < args.limit:
        failures.append(f"line coverage {line_share:.1f}% is below {args.limit:.0f}%")
    if branch_share < args.limit:
        failures.append(f"branch coverage {branch_share:.1f}% is below {args.limit:.0f}%")
    missed = defaultdict(list)
    for (name, line), count in line_counts.items():
        if count == 0:
            missed[name].append(str(line))
    for (name, line, arm, _), count in branches.items():
        if count == 0:
            missed[name].append(f"{line}({arm})")
    for name in sorted(missed):
        out.append(f"Missed in {name}: {' '.join(sorted(set(missed[name]), key=lambda item: int(item.split('(')[0])))}")
    for name in sorted(excluded_files):
        out.append(f"Excluded file {name}: {excluded_files[name]}")
    for name in sorted(excluded_at):
        for line, reason in sorted(excluded_at[name].items()):
            out.append(f"Excluded line {name}:{line}: {reason}")

    out.append("Cover points:")
    for module, point in sorted(declared | set(covers)):
        count = covers.get((module, point))
        reason = excluded_covers.get((module, point))
        if count is None:
            state = "NOT IN DATA"
        elif count == 0:
            state = "NOT HIT"
        else:
            state = str(count)
        if reason and (count is None or count == 0):
            out.append(f"  {module}.{point} {state}, excluded: {reason}")
        elif count is None or count == 0:
            out.append(f"  {module}.{point} {state}")
            failures.append(f"cover point {module}.{point} is not hit")
        else:
            out.append(f"  {module}.{point} {state}")
    for key in sorted(set(excluded_covers) - declared):
        failures.append(f"excluded cover point {key[0]}.{key[1]} is not in the RTL")

    out.append("Tests of the test plan:")
    for test in planned:
        state = "passed" if test in passed else "KNOWN FAILURE" if test in known else "NOT PASSED"
        out.append(f"  {test} {state}")
        if test not in passed and test not in known:
            failures.append(f"test plan test {test} did not pass in this run")

    for message in failures:
        out.append(f"FAIL: {message}")
    out.append("coverage: " + ("FAIL" if failures else "pass"))
    text = "\n".join(out) + "\n"
    with open(args.report, "w", encoding="utf-8") as handle:
        handle.write(text)
    print(text, end="")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
