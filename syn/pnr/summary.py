#!/usr/bin/env python3
# Table of the layout results of all units

import json
import sys
from pathlib import Path

COLUMNS = (
    ("unit", "Unit", "{}"),
    ("cells", "Cells", "{:,}"),
    ("macros", "Macros", "{}"),
    ("stdcell_area", "Cell area um2", "{:,.0f}"),
    ("die_area", "Die um2", "{:,.0f}"),
    ("WC_setup", "WC setup ps", "{:+.1f}"),
    ("WC_hold", "WC hold ps", "{:+.1f}"),
    ("BC_setup", "BC setup ps", "{:+.1f}"),
    ("BC_hold", "BC hold ps", "{:+.1f}"),
    ("WC_recovery", "WC recovery ps", "{:+.1f}"),
    ("WC_removal", "WC removal ps", "{:+.1f}"),
    ("BC_recovery", "BC recovery ps", "{:+.1f}"),
    ("BC_removal", "BC removal ps", "{:+.1f}"),
    ("reset", "Reset", "{}"),
    ("drc", "DRC", "{}"),
    ("unrouted", "Unrouted", "{}"),
    ("runtime_s", "Flow s", "{}"),
    ("result", "Result", "{}"),
)


def row_of(path):
    if not path.is_file():
        return {"unit": path.parent.name, "result": "not run"}, False
    figures = json.loads(path.read_text())
    return figures, figures.get("result") == "pass"


# A reset check of the chip reset reads none
def cell(figures, key, fmt):
    if key not in figures:
        return "-"
    if figures[key] is None:
        return "none"
    return fmt.format(figures[key])


def main():
    rows = []
    passed = True
    for name in sys.argv[1:]:
        figures, ok = row_of(Path(name))
        passed = passed and ok
        rows.append([cell(figures, key, fmt) for key, _, fmt in COLUMNS])
    print("| " + " | ".join(title for _, title, _ in COLUMNS) + " |")
    print("|" + "---|" * len(COLUMNS))
    for row in rows:
        print("| " + " | ".join(row) + " |")
    return 0 if passed and rows else 1


if __name__ == "__main__":
    sys.exit(main())
