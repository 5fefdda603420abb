#!/usr/bin/env python3
import argparse
import collections
import glob
import os
import re
import sys

from cov_report import expand_lines, read_exclusions

INSERT = re.compile(r'__vlCoverInsert\([^"]*"(rtl/[^"]+)", (\d+), (\d+), "[^"]*", "([a-z_]+)/[^"]*", '
                    r'"([^"]*)", "([^"]*)"')


def static_points(folder, errors):
    """Coverage points that Verilator declared in a model's C++, whether or not a run hit them."""
    points = {}
    sources = glob.glob(os.path.join(folder, "*.cpp"))
    if not sources:
        errors.append(f"{folder}: no C++ of a Verilator model")
    for path in sources:
        with open(path, encoding="utf-8", errors="replace") as source:
            for text in source:
                if "__vlCoverInsert(" not in text or '"rtl/' not in text:
                    continue
                match = INSERT.search(text)
                if not match:
                    errors.append(f"{path}: unparsed coverage point: {text.strip()[:160]}")
                    continue
                name, line, column, kind, comment, span = match.groups()
                point = (name, int(line), int(column), kind, comment)
                points[point] = expand_lines(span, int(line)) if kind == "v_line" else {int(line)}
    return points


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("measured", help="Verilator output folder of the measured build")
    parser.add_argument("other", help="Verilator output folder of the build that is not run")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    errors = []
    measured = static_points(args.measured, errors)
    other = static_points(args.other, errors)
    exclusions, exclusion_errors = read_exclusions(args.exclusions)
    errors.extend(exclusion_errors)
    if errors:
        print("\n".join(errors), file=sys.stderr)
        return 1

    def kept(name, line):
        return not any(entry["file"] == name and entry["first"] <= line <= entry["last"]
                       for entry in exclusions)

    # Lines and branches of the other build that the measured build does not elaborate
    measured_lines = {(point[0], line) for point, span in measured.items() if point[3] == "v_line"
                      for line in span}
    other_lines = {(point[0], line) for point, span in other.items() if point[3] == "v_line"
                   for line in span}
    only_lines = sorted(where for where in other_lines - measured_lines if kept(*where))
    only_branches = sorted(point for point in set(other) - set(measured)
                           if point[3] == "v_branch" and kept(point[0], point[1]))
    only_covers = sorted(point for point in set(other) - set(measured) if point[3] == "v_user")

    per_file = collections.defaultdict(lambda: [0, 0])
    for name, _line in only_lines:
        per_file[name][0] += 1
    for point in only_branches:
        per_file[point[0]][1] += 1
    total_lines = len({where for where in other_lines if kept(*where)})
    total_branches = sum(1 for point in other if point[3] == "v_branch" and kept(point[0], point[1]))

    rows = [f"{'file':40} {'lines':>7} {'branches':>9}"]
    for name in sorted(per_file):
        rows.append(f"{name[4:]:40} {per_file[name][0]:>7} {per_file[name][1]:>9}")
    other_name = os.path.basename(args.other.rstrip("/"))
    rows.append(f"elaborated only in {other_name}: {len(only_lines)} of {total_lines} lines, "
                f"{len(only_branches)} of {total_branches} branches, {len(only_covers)} cover points")
    with open(os.path.join(args.out, "unmeasured.txt"), "w", encoding="utf-8") as listing:
        listing.write("\n".join(rows) + "\n\n")
        listing.write("\n".join(f"{name}:{line}: line" for name, line in only_lines) + "\n")
        listing.write("\n".join(f"{name}:{line}:{column}: branch {comment}"
                                for name, line, column, _kind, comment in only_branches) + "\n")
        listing.write("\n".join(f"{name}:{line}: cover {comment}"
                                for name, line, _column, _kind, comment in only_covers) + "\n")
    print("\n".join(rows))
    return 0


if __name__ == "__main__":
    sys.exit(main())
