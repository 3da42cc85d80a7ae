#!/usr/bin/env python3
# Synthesis summary

import argparse
import re
import sys
from pathlib import Path

CELL_LINE = re.compile(r"^\s+(\d+)\s+([0-9.]+)\s+(\S+)\s*$")
MACRO_NAME = re.compile(r"^fake(ram|regfile)")
SLACK_LINE = re.compile(r"^worst slack (-?[0-9.]+)$")
ESTIMATE_LINE = re.compile(r"^Note: \[FLOW-040\] (.*)$")
ESTIMATE_MET = re.compile(r"is met with (-?[0-9.]+) ps to spare")
ESTIMATE_MISSED = re.compile(r"is missed by (-?[0-9.]+) ps")
ENDPOINT_LINE = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$")
WORST_COUNT = 10


class ReportError(Exception):
    pass


def read_cells(run_dir):
    path = run_dir / "cells.rpt"
    total = None
    cells = {}
    for line in path.read_text().splitlines():
        match = CELL_LINE.match(line)
        if not match:
            continue
        count, area, name = int(match[1]), float(match[2]), match[3]
        if name == "cells":
            if total is not None:
                raise ReportError(f"{path}: more than one module")
            total = area
        else:
            cells[name] = (count, area)
    if total is None or not cells:
        raise ReportError(f"{path}: no cell table")
    if abs(sum(area for _, area in cells.values()) - total) > 0.01 * max(total, 1.0):
        raise ReportError(f"{path}: cell areas do not add up to {total}")
    return total, cells


def read_slack(run_dir):
    path = run_dir / "setup.rpt"
    for line in path.read_text().splitlines():
        match = SLACK_LINE.match(line.strip())
        if match:
            return float(match[1])
    raise ReportError(f"{path}: no worst slack")


def read_estimate(run_dir):
    path = run_dir / "synth.log"
    for line in path.read_text().splitlines():
        match = ESTIMATE_LINE.match(line)
        if not match:
            continue
        met = ESTIMATE_MET.search(match[1])
        missed = ESTIMATE_MISSED.search(match[1])
        if met:
            return match[1], float(met[1])
        if missed:
            return match[1], -float(missed[1])
        raise ReportError(f"{path}: estimate note cannot be parsed: {match[1]}")
    raise ReportError(f"{path}: no estimate note")


def read_endpoints(run_dir):
    path = run_dir / "endpoints.rpt"
    endpoints = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        match = ENDPOINT_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: line cannot be parsed: {line}")
        endpoints.append((float(match[2]), match[1], match[3]))
    if not endpoints:
        raise ReportError(f"{path}: no endpoints")
    return sorted(endpoints)


def unit_of(pin):
    # Keep the instances, drop generate scopes and the register or pin itself
    scopes = re.split(r"\.(?![^\[]*\])", pin.split("/")[0])
    instances = [scope for scope in scopes[:-1] if scope.startswith("u_")]
    return ".".join(instances) if instances else "top"


def short(pin):
    return re.sub(r"\$_[A-Z0-9_]+_", "", pin)


def summarize(run_dir):
    total, cells = read_cells(run_dir)
    macros = {name: value for name, value in cells.items() if MACRO_NAME.match(name)}
    macro_area = sum(area for _, area in macros.values())
    estimate, estimate_slack = read_estimate(run_dir)
    return {
        "total": total,
        "cell_area": total - macro_area,
        "macros": macros,
        "slack": read_slack(run_dir),
        "estimate": estimate,
        "estimate_slack": estimate_slack,
        "endpoints": read_endpoints(run_dir),
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top-dir", required=True, type=Path)
    parser.add_argument("--tcam-dir", required=True, type=Path)
    parser.add_argument("--ratio", required=True, type=float)
    parser.add_argument("--output", required=True, type=Path)
    args = parser.parse_args()

    try:
        top = summarize(args.top_dir)
        tcam = summarize(args.tcam_dir)
    except (OSError, ReportError) as error:
        print(f"synth: FAIL: {error}")
        sys.exit(1)

    limit = args.ratio * tcam["cell_area"]
    area_met = top["cell_area"] <= limit
    slack_met = top["estimate_slack"] >= 0.0 and tcam["estimate_slack"] >= 0.0

    lines = [
        "Synthesis results (slow corner, 575 MHz)",
        "",
        f"Top standard-cell area, macros excluded: {top['cell_area']:.1f} um2",
        f"Top area with macros: {top['total']:.1f} um2",
        f"Overflow TCAM area on its own: {tcam['cell_area']:.1f} um2",
        f"Area limit ({args.ratio:g} x TCAM): {limit:.1f} um2, "
        + ("met" if area_met else "missed"),
        f"Top worst setup slack, layout estimate: {top['estimate_slack']:.1f} ps",
        f"Top worst setup slack, ideal clock before repair: {top['slack']:.1f} ps",
        f"TCAM worst setup slack, layout estimate: {tcam['estimate_slack']:.1f} ps",
        f"TCAM worst setup slack, ideal clock before repair: {tcam['slack']:.1f} ps",
        "",
        "Macros of the top:",
    ]
    for name, (count, area) in sorted(top["macros"].items()):
        lines.append(f"  {count:4d} x {name}  {area:.1f} um2")
    if not top["macros"]:
        lines.append("  none")

    worst_by_unit = {}
    for slack, end, start in top["endpoints"]:
        worst_by_unit.setdefault(unit_of(end), (slack, end, start))
    count = len(top["endpoints"])
    lines += ["", f"Worst setup path of each unit, ideal clock ({count} worst endpoints):"]
    for unit, (slack, end, start) in sorted(worst_by_unit.items(), key=lambda item: item[1][0]):
        lines.append(f"  {slack:8.1f} ps  {unit}: {short(start)} -> {short(end)}")
    lines += ["", f"{WORST_COUNT} worst setup endpoints of the top, ideal clock:"]
    for slack, end, start in top["endpoints"][:WORST_COUNT]:
        lines.append(f"  {slack:8.1f} ps  {short(start)} -> {short(end)}")
    args.output.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))

    if not (area_met and slack_met):
        print("synth: FAIL: area or setup target missed")
        sys.exit(1)
    print("synth: pass")


if __name__ == "__main__":
    main()
