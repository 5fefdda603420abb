#!/usr/bin/env python3

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
FIGURE = re.compile(r"^(?P<key>cells|macros|area|utilization|unrouted) (?P<value>-?\d+(?:\.\d+)?)$")
SLACK = re.compile(r"^(?P<key>setup|hold) (?P<corner>\w+) (?P<value>-?\d+(?:\.\d+)?)$")
TIME = re.compile(r"^(?P<step>\w+) (?P<seconds>\d+)$")
STEPS = ("synth", "ref", "flow", "eqcheck")
COLUMNS = ["unit", "build", "cells", "macros", "area um2", "util %"]
COLUMNS += [f"{check} {corner} ps" for corner in CORNERS for check in ("setup", "hold")]
COLUMNS += ["DRC", "unrouted", "eqcheck", "minutes"]


def fail(message):
    print(f"pnr_table: {message}", file=sys.stderr)
    sys.exit(1)


def read_lines(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return [line.strip() for line in path.read_text().splitlines() if line.strip()]


def unit_figures(unit_dir):
    unit = unit_dir.name
    reports = unit_dir / "flow" / "reports" / "asap7" / unit / "base"
    figures = {"unit": unit}

    # Build of the file list
    figures["build"] = read_lines(unit_dir / "build.txt")[0]

    # Step times, and how the run ended
    seconds = {}
    for line in read_lines(unit_dir / "times.txt"):
        match = TIME.match(line)
        if not match:
            fail(f"{unit_dir / 'times.txt'}: cannot read '{line}'")
        seconds[match["step"]] = int(match["seconds"])
    status = read_lines(unit_dir / "status.txt")[0]
    if status != "passed" or set(seconds) != set(STEPS):
        fail(f"{unit}: run did not finish ({status})")
    figures["minutes"] = f"{sum(seconds.values()) / 60:.1f}"

    # Layout figures
    for line in read_lines(reports / "6_unit.rpt"):
        match = FIGURE.match(line) or SLACK.match(line)
        if not match:
            fail(f"{reports / '6_unit.rpt'}: cannot read '{line}'")
        key = match["key"]
        if "corner" in match.groupdict():
            key = f"{key} {match['corner']} ps"
        elif key == "area":
            key = "area um2"
        elif key == "utilization":
            key = "util %"
        figures[key] = match["value"]

    # Router DRC report: one "violation type" line per violation, empty when clean
    drc = reports / "5_route_drc.rpt"
    if not drc.is_file():
        fail(f"{drc} is missing")
    figures["DRC"] = str(sum(1 for line in drc.read_text().splitlines()
                             if line.startswith("violation type")))

    # Equivalence
    result = read_lines(unit_dir / "eqcheck.txt")[0]
    figures["eqcheck"] = result

    missing = [column for column in COLUMNS if column not in figures]
    if missing:
        fail(f"{unit}: no figure for {', '.join(missing)}")
    return figures


def main():
    if len(sys.argv) < 2:
        fail("usage: pnr_table.py UNIT_DIR..")
    rows = [unit_figures(Path(name)) for name in sys.argv[1:]]
    widths = [max(len(column), *(len(row[column]) for row in rows)) for column in COLUMNS]
    print("  ".join(column.ljust(width) for column, width in zip(COLUMNS, widths)))
    for row in rows:
        print("  ".join(row[column].ljust(width) for column, width in zip(COLUMNS, widths)))


if __name__ == "__main__":
    main()
