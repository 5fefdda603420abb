#!/usr/bin/env python3

import re
import sys
from pathlib import Path

WIDE_SPACING = 0.072  # M4 spacing to a shape wider than 0.025 um
RECT = re.compile(r"^(\s*RECT) (\S+) (\S+) (\S+) (\S+) ;$")


def main():
    if len(sys.argv) != 3:
        sys.exit("pnr_ram_lef: usage: pnr_ram_lef.py SOURCE_LEF TARGET_LEF")
    source, target = Path(sys.argv[1]), Path(sys.argv[2])
    lines = source.read_text().splitlines()

    # Block width and the reach of the signal pins from each side
    size = re.search(r"^\s*SIZE (\S+) BY (\S+) ;", "\n".join(lines), re.M)
    if not size:
        sys.exit(f"pnr_ram_lef: {source} has no SIZE")
    width = float(size[1])
    left_reach = 0.0
    right_reach = 0.0
    pin = None
    for line in lines:
        start = re.match(r"^\s*PIN (\S+)", line)
        if start:
            pin = start[1]
        elif pin and line.strip() == f"END {pin}":
            pin = None
        rect = RECT.match(line)
        if rect and pin and pin not in ("VDD", "VSS"):
            x0, x1 = float(rect[2]), float(rect[4])
            if x0 == 0.0:
                left_reach = max(left_reach, x1)
            if x1 == width:
                right_reach = max(right_reach, width - x0)

    # Supply straps pulled back from those pins
    low = left_reach + WIDE_SPACING if left_reach else 0.0
    high = width - right_reach - WIDE_SPACING if right_reach else width
    changed = 0
    out = []
    pin = None
    for line in lines:
        start = re.match(r"^\s*PIN (\S+)", line)
        if start:
            pin = start[1]
        elif pin and line.strip() == f"END {pin}":
            pin = None
        rect = RECT.match(line)
        if rect and pin in ("VDD", "VSS"):
            x0, y0, x1, y1 = (float(value) for value in rect.groups()[1:])
            new_x0, new_x1 = max(x0, low), min(x1, high)
            if (new_x0, new_x1) != (x0, x1):
                changed += 1
                line = f"{rect[1]} {new_x0:.3f} {rect[3]} {new_x1:.3f} {rect[5]} ;"
        out.append(line)
    if changed == 0:
        sys.exit(f"pnr_ram_lef: {source} has no strap within {WIDE_SPACING} um of a pin")

    # Make reads this on every call, so an unchanged copy keeps its time stamp.
    text = "\n".join(out) + "\n"
    if target.is_file() and target.read_text() == text:
        return
    target.parent.mkdir(parents=True, exist_ok=True)
    target.write_text(text)


if __name__ == "__main__":
    main()
