#!/usr/bin/env python3
# Layout sign-off check

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
RESET_CHECKS = ("recovery", "removal")
COUNTS = ("nets", "unrouted", "routed", "reset_ends", "untimed_ports")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def read_metrics(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path} is not JSON: {error}") from error


def metric(metrics, name, path):
    if name not in metrics:
        raise ReportError(f"{path} has no {name}")
    return metrics[name]


# A reset check reads none only where no path is timed
def read_checks(path):
    values = {}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        words = line.split()
        if len(words) == 4 and words[0] == "slack" and words[1] in CORNERS and words[2] in CHECKS + RESET_CHECKS:
            key = (words[1], words[2])
            if words[3] == "none" and words[2] in RESET_CHECKS:
                values[key] = None
                continue
            try:
                values[key] = float(words[3])
            except ValueError as error:
                raise ReportError(f"{path}:{number}: no slack in '{line}'") from error
        elif len(words) == 2 and words[0] in COUNTS and words[1].isdigit():
            values[words[0]] = int(words[1])
        else:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
    wanted = [(corner, check) for corner in CORNERS for check in CHECKS + RESET_CHECKS]
    wanted += list(COUNTS)
    for key in wanted:
        if key not in values:
            raise ReportError(f"{path} has no line for {key}")
    return values


# The floorplan step notes whether the unit reset is timed or is the chip reset
def read_reset_mode(path):
    lines = read_text(path).split("\n")
    words = lines[0].split()
    if len(words) != 2 or words[0] != "reset" or words[1] not in ("timed", "asynchronous"):
        raise ReportError(f"{path}:1: cannot read '{lines[0]}'")
    if any(line.strip() for line in lines[1:]):
        raise ReportError(f"{path} has more than one line")
    return words[1]


# Each violation starts with its type line and goes on with sources and a box
def count_drc(path):
    count = 0
    for number, line in enumerate(read_text(path).splitlines(), 1):
        text = line.strip()
        if not text:
            continue
        if text.startswith("violation type:"):
            count += 1
        elif not re.match(r"(srcs:|bbox|comment:|congestion information:)", text):
            raise ReportError(f"{path}:{number}: cannot read '{text}'")
    return count


def flow_seconds(log_dir):
    logs = sorted(log_dir.glob("[1-6]_*.log"))
    if not logs:
        raise ReportError(f"{log_dir} has no step logs")
    total = 0.0
    for log in logs:
        match = re.search(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec", read_text(log))
        if not match:
            raise ReportError(f"{log} has no elapsed time")
        hours, minutes, seconds = match.groups()
        total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    return total


def check(unit, work):
    reports = work / "reports" / "asap7" / unit / "base"
    logs = work / "logs" / "asap7" / unit / "base"

    print(f"check_layout: reading the reports of {unit}")
    checks = read_checks(reports / "6_checks.rpt")
    reset_mode = read_reset_mode(reports / "2_1_reset_timing.rpt")
    drc = count_drc(reports / "5_route_drc.rpt")
    route_metrics = read_metrics(logs / "5_2_route.json")
    router_drc = metric(route_metrics, "detailedroute__route__drc_errors", logs / "5_2_route.json")
    if router_drc != drc:
        raise ReportError(f"the router counted {router_drc} violations and its report lists {drc}")
    final = read_metrics(logs / "6_report.json")
    figures = {
        "unit": unit,
        "cells": metric(final, "finish__design__instance__count__stdcell", logs / "6_report.json"),
        "macros": metric(final, "finish__design__instance__count__macros", logs / "6_report.json"),
        "stdcell_area": metric(final, "finish__design__instance__area__stdcell", logs / "6_report.json"),
        "die_area": metric(final, "finish__design__die__area", logs / "6_report.json"),
        "drc": drc,
        "unrouted": checks["unrouted"],
        "reset": reset_mode,
        "reset_ends": checks["reset_ends"],
        "runtime_s": round(flow_seconds(logs)),
    }
    for corner in CORNERS:
        for kind in CHECKS + RESET_CHECKS:
            figures[f"{corner}_{kind}"] = checks[(corner, kind)]

    failures = []
    if checks["unrouted"] != 0 or checks["routed"] != 1:
        failures.append(f"{checks['unrouted']} of {checks['nets']} nets unrouted")
    if drc != 0:
        failures.append(f"{drc} router DRC violations")
    if checks["untimed_ports"] != 0:
        failures.append(f"{checks['untimed_ports']} ports lack a minimum or maximum delay")
    for corner in CORNERS:
        for kind in CHECKS:
            if checks[(corner, kind)] < 0:
                failures.append(f"{kind} slack {checks[(corner, kind)]} ps at {corner}")

    # A timed reset must reach its registers and meet both checks at both corners
    if reset_mode == "timed":
        if checks["reset_ends"] == 0:
            failures.append("the reset is timed but reaches no recovery check")
        for corner in CORNERS:
            for kind in RESET_CHECKS:
                slack = checks[(corner, kind)]
                if slack is None:
                    failures.append(f"no {kind} check at {corner}")
                elif slack < 0:
                    failures.append(f"{kind} slack {slack} ps at {corner}")
    figures["result"] = "pass" if not failures else "fail"
    return figures, failures


def main():
    parser = argparse.ArgumentParser(description="Judge one unit's layout by the flow's reports")
    parser.add_argument("--unit", required=True)
    parser.add_argument("--work", required=True, type=Path)
    parser.add_argument("--summary", required=True, type=Path)
    args = parser.parse_args()

    try:
        figures, failures = check(args.unit, args.work)
    except ReportError as error:
        print(f"check_layout: FAIL: {args.unit}: {error}")
        args.summary.write_text(json.dumps({"unit": args.unit, "result": "unread"}) + "\n")
        return 1

    args.summary.write_text(json.dumps(figures) + "\n")
    shown = {key: "none" if value is None else value for key, value in figures.items()}
    print(
        "check_layout: {unit}: {cells} cells, {macros} macros, {stdcell_area:.0f} um2 of cells "
        "on {die_area:.0f} um2, setup WC {WC_setup} BC {BC_setup} ps, hold WC {WC_hold} "
        "BC {BC_hold} ps, recovery WC {WC_recovery} BC {BC_recovery} ps, removal WC {WC_removal} "
        "BC {BC_removal} ps ({reset} reset, {reset_ends} ends), {drc} DRC, {unrouted} unrouted, "
        "{runtime_s} s".format(**shown)
    )
    for failure in failures:
        print(f"check_layout: FAIL: {args.unit}: {failure}")
    if not failures:
        print(f"check_layout: {args.unit} pass")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
