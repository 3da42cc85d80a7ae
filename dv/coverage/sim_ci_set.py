#!/usr/bin/env python3
# Second simulator's CI set

import argparse
import glob
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from check import fail, parse_key, read_data, read_exclusions, span_lines, code_of  # noqa: E402

VERDICT = re.compile(r"^(\w+)\.second (\d+) s: ")


# Name the lines, branches and cover points of the RTL that one test reached, as check.py counts them
def reached_points(path, rtl_dir, excluded_files, excluded_at):
    reached = set()
    for key, count in read_data(path).items():
        if count == 0:
            continue
        fields = parse_key(key)
        kind, source = fields.get("t"), fields.get("f", "")
        if kind is None or not source or not fields.get("l", "").isdigit():
            fail(f"{path}: point {key!r} cannot be read")
        real = os.path.realpath(source)
        if not real.startswith(rtl_dir + os.sep):
            continue
        name = os.path.relpath(real, rtl_dir)
        first = int(fields["l"])
        if kind == "user":
            module = fields.get("page", "").partition("/")[2].split("__", 1)[0]
            reached.add(("cover", module, fields.get("o", "")))
            continue
        if name in excluded_files:
            continue
        spanned = span_lines(fields.get("S"), first)
        if any(line in excluded_at.get(name, {}) for line in spanned | {first}):
            continue
        reached.update(("line", name, line) for line in spanned)
        if kind == "branch":
            reached.add(("branch", name, first, fields.get("o", ""), fields.get("n", "")))
    return reached


def main():
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    parser = argparse.ArgumentParser()
    parser.add_argument("--coverage", default=os.path.join(root, "build/harness/coverage"),
                        help="folder of the per-test coverage data of the Verilator run")
    parser.add_argument("--times", nargs="+",
                        default=[os.path.join(root, "build/harness-sim/logs"),
                                 os.path.join(root, "build/harness/logs")],
                        help="log folders with NAME.second.verdict files, later ones taking precedence")
    parser.add_argument("--rtl", default=os.path.join(root, "rtl"))
    parser.add_argument("--exclusions", default=os.path.join(root, "dv/coverage/exclusions.tsv"))
    parser.add_argument("--keep", default="", help="tests that are always in the set")
    parser.add_argument("--skip", default="", help="tests that are never in the set")
    args = parser.parse_args()

    rtl_dir = os.path.realpath(args.rtl)
    excluded_files, excluded_lines, _ = read_exclusions(args.exclusions, rtl_dir)

    # Resolve line exclusions as check.py does
    excluded_at = {}
    for name, text, _, number in excluded_lines:
        with open(os.path.join(rtl_dir, name), encoding="utf-8") as handle:
            matches = [index for index, line in enumerate(handle.read().splitlines(), 1)
                       if code_of(line) == text]
        if len(matches) != 1:
            fail(f"{args.exclusions}:{number}: {len(matches)} lines of {name} read '{text}', one wanted")
        excluded_at.setdefault(name, {})[matches[0]] = True

    # Read the points of every test
    paths = sorted(glob.glob(os.path.join(args.coverage, "*.dat")))
    if not paths:
        fail(f"no coverage data in {args.coverage}")
    points = {}
    for path in paths:
        points[os.path.basename(path)[:-4]] = reached_points(path, rtl_dir, excluded_files, excluded_at)
    union = set().union(*points.values())
    print(f"{len(points)} tests reach {len(union)} points")

    # Read the second simulator's time of each test
    seconds = {}
    for folder in args.times:
        for path in glob.glob(os.path.join(folder, "*.second.verdict")):
            with open(path, encoding="utf-8") as handle:
                match = VERDICT.match(handle.read())
            if not match:
                fail(f"{path} cannot be read")
            seconds[match.group(1)] = int(match.group(2))
    if not seconds:
        fail(f"no times of the second simulator in {' '.join(args.times)}")
    skipped = set(args.skip.split())
    untimed = sorted(set(points) - set(seconds) - skipped)
    if untimed:
        print(f"No time on the second simulator, left out: {' '.join(untimed)}")

    # Start from the kept tests
    chosen = args.keep.split()
    for test in chosen:
        if test not in points or test not in seconds:
            fail(f"kept test {test} has no coverage data or no time on the second simulator")
    covered = set().union(*(points[test] for test in chosen))

    # Add the test with the fewest seconds per new point until no test adds one
    candidates = {test for test in points
                  if test in seconds and test not in chosen and test not in skipped}
    while True:
        gains = {test: len(points[test] - covered) for test in candidates}
        best = min((test for test in gains if gains[test]),
                   key=lambda test: (max(seconds[test], 1) / gains[test], test), default=None)
        if best is None:
            break
        print(f"  {best}: {gains[best]} new points, {seconds[best]} s")
        chosen.append(best)
        candidates.discard(best)
        covered |= points[best]

    # Drop the dearest tests whose points the others reach
    for test in sorted(chosen, key=lambda test: (-seconds[test], test)):
        if test in args.keep.split():
            continue
        others = [other for other in chosen if other != test]
        if points[test] <= set().union(*(points[other] for other in others)):
            print(f"  {test}: dropped, the others reach its points")
            chosen = others

    # Report
    missed = union - covered
    total = sum(seconds[test] for test in chosen)
    print(f"Chosen ({len(chosen)} tests, {total} s on the second simulator):")
    print(" ".join(sorted(chosen)))
    print(f"Covers {len(covered)} of {len(union)} points")
    for point in sorted(missed, key=str):
        owners = sorted(test for test in points if point in points[test])
        print(f"  not covered: {' '.join(map(str, point))}, reached only by {' '.join(owners)}")


if __name__ == "__main__":
    main()
