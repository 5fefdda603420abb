#!/usr/bin/env python3

import re
import sys
from pathlib import Path

ENDPOINT = re.compile(r"^Endpoint (?P<pin>\S+), slack (?P<slack>-?\d+(?:\.\d+)?), from (?P<start>\S+)$")
WNS = re.compile(r"^wns (?P<slack>-?\d+(?:\.\d+)?)$")
INSTANCE = re.compile(r"^\s*(?P<module>chr_\w+)\s*(?P<params>#\s*\()?", re.MULTILINE)
NAME = re.compile(r"\s*(?P<name>u_\w+)\s*\(")
GENERATE = re.compile(r"^g_\w+(\[\d+\])?$")


def fail(message):
    print(f"synth_slack: {message}", file=sys.stderr)
    sys.exit(1)


def read_lines(path):
    if not path.is_file():
        fail(f"{path} is missing")
    lines = [line.rstrip("\n") for line in path.read_text().splitlines() if line.strip()]
    if not lines:
        fail(f"{path} is empty")
    return lines


def instances(top_rtl):
    if not top_rtl.is_file():
        fail(f"{top_rtl} is missing")
    text = top_rtl.read_text()
    found = {}
    for match in INSTANCE.finditer(text):
        position = match.end()
        if match["params"]:
            depth = 1
            while depth and position < len(text):
                depth += {"(": 1, ")": -1}.get(text[position], 0)
                position += 1
        name = NAME.match(text, position)
        if name:
            found[name["name"]] = match["module"]
    if not found:
        fail(f"no instances found in {top_rtl}")
    return found


# An endpoint belongs to the instance that begins its name, past generate blocks such as
# g_lane[1], and otherwise to the top.
def unit_of(pin, units, top):
    for part in pin.split("/")[0].split("."):
        if GENERATE.match(part):
            continue
        return units.get(part, top)
    return top


def main():
    if len(sys.argv) != 3:
        fail("usage: synth_slack.py TOP_RTL REPORT_DIR")
    top_rtl = Path(sys.argv[1])
    report_dir = Path(sys.argv[2])
    units = instances(top_rtl)
    top = top_rtl.stem

    wns_lines = read_lines(report_dir / "wns.rpt")
    wns = [WNS.match(line) for line in wns_lines]
    if len(wns) != 1 or wns[0] is None:
        fail(f"cannot read {report_dir / 'wns.rpt'}")

    worst = {}
    count = 0
    for number, line in enumerate(read_lines(report_dir / "endpoints.rpt"), 1):
        match = ENDPOINT.match(line)
        if match is None:
            fail(f"{report_dir / 'endpoints.rpt'}:{number}: cannot read: {line}")
        unit = unit_of(match["pin"], units, top)
        slack = float(match["slack"])
        count += 1
        if unit not in worst or slack < worst[unit][0]:
            worst[unit] = (slack, match["pin"], match["start"])

    print(f"{report_dir}: worst slack {float(wns[0]['slack']):.1f} ps, {count} endpoints reported")
    print(f"{'unit':<20} {'slack (ps)':>10}  path")
    for unit, (slack, pin, start) in sorted(worst.items(), key=lambda item: item[1][0]):
        print(f"{unit:<20} {slack:>10.1f}  {start} -> {pin}")
    missing = sorted(set(units.values()) - set(worst))
    if missing:
        print(f"not among the reported endpoints: {', '.join(missing)}")


if __name__ == "__main__":
    main()
