#!/usr/bin/env python3
# Run record check

import argparse
import json
import re
import sys
from collections import Counter

MESSAGE = re.compile(r"^(Warning|ERROR|Note): \[([A-Z]+-\d+(?:/\w+)?)\] (.*)$")
LOOKS_LIKE_MESSAGE = re.compile(r"^(warning|error|note|fatal)\b", re.IGNORECASE)


def fail(step, text):
    print(f"{step}: FAIL: {text}")
    sys.exit(1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--step", required=True)
    parser.add_argument("--allow", action="append", default=[])
    parser.add_argument("--warnings", choices=["fail", "report"], default="fail")
    parser.add_argument("--exit-code", type=int, required=True)
    parser.add_argument("record")
    parser.add_argument("log")
    args = parser.parse_args()
    step = args.step

    # Load the record
    try:
        with open(args.record, encoding="utf-8") as handle:
            record = json.load(handle)
        end = record["end"]
        exit_code = record["exit_code"]
        counts = record["counts"]
        warning_count = int(counts["warnings"])
        error_count = int(counts["errors"])
        reasons = record["reasons"]
    except (OSError, ValueError, KeyError, TypeError) as error:
        fail(step, f"run record {args.record} cannot be read ({error})")
    if record.get("schema") != "run-record/0":
        fail(step, f"unknown run record schema {record.get('schema')!r}")

    # Take the record only if it tells of the run that was seen
    if exit_code != args.exit_code:
        fail(step, f"record says exit code {exit_code}, the run gave {args.exit_code}")

    # Read every message of the log
    try:
        with open(args.log, encoding="utf-8", errors="replace") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        fail(step, f"log {args.log} cannot be read ({error})")
    warnings = Counter()
    errors = []
    for number, line in enumerate(lines, 1):
        match = MESSAGE.match(line)
        if match:
            kind, code, text = match.groups()
            if kind == "Warning":
                warnings[code.split("/")[0]] += 1
                print(f"{step}: warning {code}: {text}")
            elif kind == "ERROR":
                errors.append(f"{code}: {text}")
                print(f"{step}: error {code}: {text}")
        elif LOOKS_LIKE_MESSAGE.match(line):
            fail(step, f"log line {number} cannot be parsed: {line}")

    # Cross-check the log against the record
    if sum(warnings.values()) != warning_count:
        fail(step, f"log has {sum(warnings.values())} warnings, record {warning_count}")
    if len(errors) != error_count:
        fail(step, f"log has {len(errors)} errors, record {error_count}")

    # Judge the run
    if end != "pass" or exit_code != 0 or error_count:
        for reason in reasons:
            print(f"{step}: reason {reason.get('code')}: {reason.get('detail')}")
        fail(step, f"run ended {end} with exit code {exit_code}")
    refused = sorted(code for code in warnings if code not in args.allow)
    if refused and args.warnings == "fail":
        fail(step, "warnings not waived: " + ", ".join(refused))
    print(f"{step}: pass ({warning_count} warnings, {len(errors)} errors)")


if __name__ == "__main__":
    main()
