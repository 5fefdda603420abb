#!/usr/bin/env python3

import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
FIGURE = re.compile(r"^(?P<key>cells|macros|area|utilization|unrouted) (?P<value>-?\d+(?:\.\d+)?)$")
SLACK = re.compile(r"^(?P<key>setup|hold) (?P<corner>\w+) (?P<value>-?\d+(?:\.\d+)?)$")
TIME = re.compile(r"^(?P<step>\w+) (?P<seconds>\d+)$")
DRC_RECORD = re.compile(r"^\s*(srcs:|bbox\b|congestion information:|comment:)")
STEPS = ("synth", "ref", "flow", "eqcheck", "check")
SLACKS = [f"{check} {corner} ps" for corner in CORNERS for check in ("setup", "hold")]
COLUMNS = ["unit", "build", "rtl", "cells", "macros", "area um2", "util %"]
COLUMNS += SLACKS
COLUMNS += ["DRC", "unrouted", "eqcheck", "minutes"]
LAYOUT_COLUMNS = ["cells", "macros", "area um2", "util %", *SLACKS, "DRC", "unrouted"]

# worst_slack gives about 1e30 where no path is timed
NO_PATH = 1e9


class Unreadable(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise Unreadable(f"{path} is missing")
    lines = [line.strip() for line in path.read_text().splitlines() if line.strip()]
    if not lines:
        raise Unreadable(f"{path} is empty")
    return lines


def layout_figures(unit_dir):
    unit = unit_dir.name
    reports = unit_dir / "flow" / "reports" / "asap7" / unit / "base"
    figures = {}

    # Unit report of syn/pnr_report.tcl
    report = reports / "6_unit.rpt"
    for line in read_lines(report):
        match = FIGURE.match(line) or SLACK.match(line)
        if not match:
            raise Unreadable(f"{report}: cannot read '{line}'")
        key = match["key"]
        if "corner" in match.groupdict():
            key = f"{key} {match['corner']} ps"
        elif key == "area":
            key = "area um2"
        elif key == "utilization":
            key = "util %"
        if key in figures:
            raise Unreadable(f"{report}: '{key}' given twice")
        figures[key] = match["value"]

    # Router DRC report: a "violation type" line and its record lines per violation, empty
    # when clean
    drc = reports / "5_route_drc.rpt"
    if not drc.is_file():
        raise Unreadable(f"{drc} is missing")
    violations = 0
    for line in drc.read_text().splitlines():
        if not line.strip() or DRC_RECORD.match(line):
            continue
        if line.strip().startswith("violation type"):
            violations += 1
        else:
            raise Unreadable(f"{drc}: cannot read '{line.strip()}'")
    figures["DRC"] = str(violations)

    missing = [column for column in LAYOUT_COLUMNS if column not in figures]
    if missing:
        raise Unreadable(f"{report}: no figure for {', '.join(missing)}")
    return figures


def layout_faults(figures):
    faults = []
    for column in SLACKS:
        slack = float(figures[column])
        if abs(slack) >= NO_PATH:
            faults.append(f"{column[:-3]}: no path timed")
        elif math.copysign(1.0, slack) < 0:
            faults.append(f"{column[:-3]} slack {figures[column]} ps")
    if int(figures["DRC"]) != 0:
        faults.append(f"{figures['DRC']} router DRC violations")
    if int(figures["unrouted"]) != 0:
        faults.append(f"{figures['unrouted']} unrouted nets")
    return faults


def check(unit_dir):
    """Judges a layout and its proof, before the run writes its status."""
    try:
        faults = layout_faults(layout_figures(unit_dir))
        result = read_lines(unit_dir / "eqcheck.txt")[0]
    except Unreadable as error:
        faults = [str(error)]
    else:
        if not result.startswith("equivalent"):
            faults.append(f"equivalence: {result}")
    for fault in faults:
        print(f"{unit_dir.name}: {fault}")
    return 1 if faults else 0


def unit_row(unit_dir):
    unit = unit_dir.name
    row = {"unit": unit}
    faults = []
    try:
        row["build"] = read_lines(unit_dir / "build.txt")[0]
        row["rtl"] = read_lines(unit_dir / "rtl.txt")[0]
        if row["rtl"].endswith("+changes"):
            faults.append(f"RTL differs from commit {row['rtl'][:-8]}")

        # Step times, and how the run ended
        seconds = {}
        for line in read_lines(unit_dir / "times.txt"):
            match = TIME.match(line)
            if not match:
                raise Unreadable(f"{unit_dir / 'times.txt'}: cannot read '{line}'")
            seconds[match["step"]] = int(match["seconds"])
        row["minutes"] = f"{sum(seconds.values()) / 60:.1f}"
        status = read_lines(unit_dir / "status.txt")[0]
        if status != "passed" or set(seconds) != set(STEPS):
            faults.append(f"run did not pass ({status})")

        row["eqcheck"] = read_lines(unit_dir / "eqcheck.txt")[0]
        if not row["eqcheck"].startswith("equivalent"):
            faults.append(f"equivalence: {row['eqcheck']}")

        figures = layout_figures(unit_dir)
        row.update(figures)
        faults += layout_faults(figures)
    except Unreadable as error:
        faults.append(str(error))
    return row, faults


def main():
    args = sys.argv[1:]
    if len(args) == 2 and args[0] == "--check":
        sys.exit(check(Path(args[1])))
    if not args or args[0].startswith("-"):
        sys.exit("pnr_table: usage: pnr_table.py UNIT_DIR.. | --check UNIT_DIR")

    rows = []
    failed = False
    for name in args:
        row, faults = unit_row(Path(name))
        rows.append(row)
        for fault in faults:
            print(f"pnr_table: {row['unit']}: {fault}", file=sys.stderr)
        failed = failed or bool(faults)
    widths = [max(len(column), *(len(row.get(column, "-")) for row in rows)) for column in COLUMNS]
    print("  ".join(column.ljust(width) for column, width in zip(COLUMNS, widths)))
    for row in rows:
        print("  ".join(row.get(column, "-").ljust(width) for column, width in zip(COLUMNS, widths)))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
