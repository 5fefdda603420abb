#!/usr/bin/env python3
import argparse
import collections
import re
import sys

RTL_PREFIX = "rtl/"


def parse_points(path):
    points = collections.defaultdict(int)
    spans = {}
    with open(path, encoding="utf-8", errors="replace") as data:
        for text in data:
            if not text.startswith("C '"):
                continue
            key, count = text[3:].rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01")[1:])
            name = fields.get("f", "")
            if not name.startswith(RTL_PREFIX):
                continue
            kind = fields.get("page", "").split("/", 1)[0]
            point = (name, int(fields.get("l", 0)), fields.get("n", ""), kind, fields.get("o", ""))

            # Specializations and instances of one module share a point.
            points[point] += int(count)
            spans[point] = expand_lines(fields.get("S", ""), point[1])
    return points, spans


def expand_lines(text, line):
    lines = set()
    for part in filter(None, text.split(",")):
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines or {line}


def read_exclusions(path):
    exclusions = []
    errors = []
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"(\S+?)(?::(\d+)(?:-(\d+))?)?\s+(.*\S)", text)
            if not match or len(match.group(4).split()) < 3:
                errors.append(f"{path}:{number}: an exclusion needs a location and a reason")
                continue
            name, first, last, reason = match.groups()
            first = int(first) if first else 0
            last = int(last) if last else (first if first else 1 << 30)
            exclusions.append({"file": name, "first": first, "last": last,
                               "reason": reason, "used": 0, "where": f"{path}:{number}"})
    return exclusions, errors


def excluded(exclusions, name, lines):
    for entry in exclusions:
        if entry["file"] == name and any(entry["first"] <= line <= entry["last"] for line in lines):
            entry["used"] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    points, spans = parse_points(args.merged)
    exclusions, errors = read_exclusions(args.exclusions)

    # LINES
    # A line is hit when every block that contains it was entered.
    line_counts = {}
    for point, count in points.items():
        if point[3] != "v_line":
            continue
        for line in spans[point]:
            where = (point[0], line)
            line_counts[where] = min(line_counts.get(where, count), count)

    files = collections.defaultdict(lambda: {"lines": [0, 0], "branches": [0, 0], "excluded": 0})
    missed = []
    for (name, line), count in sorted(line_counts.items()):
        if excluded(exclusions, name, [line]):
            files[name]["excluded"] += 1
            continue
        files[name]["lines"][1] += 1
        if count:
            files[name]["lines"][0] += 1
        else:
            missed.append(f"{name}:{line}: line")

    # BRANCHES
    covers = []
    for point, count in sorted(points.items()):
        name, line, column, kind, comment = point
        if kind == "v_branch":
            if excluded(exclusions, name, [line]):
                files[name]["excluded"] += 1
                continue
            files[name]["branches"][1] += 1
            if count:
                files[name]["branches"][0] += 1
            else:
                missed.append(f"{name}:{line}:{column}: branch {comment}")
        elif kind == "v_user":
            covers.append((name, line, comment, count, excluded(exclusions, name, [line])))

    # SUMMARY
    total = {"lines": [0, 0], "branches": [0, 0], "excluded": 0}
    rows = []
    header = f"{'file':40} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6} {'excl':>5}"
    rows.append(header)
    rows.append("-" * len(header))
    for name in sorted(files):
        entry = files[name]
        for metric in ("lines", "branches"):
            total[metric][0] += entry[metric][0]
            total[metric][1] += entry[metric][1]
        total["excluded"] += entry["excluded"]
        rows.append(format_row(name[len(RTL_PREFIX):], entry))
    rows.append("-" * len(header))
    rows.append(format_row("total", total))

    rows.append("")
    hit_covers = sum(1 for cover in covers if cover[3] and not cover[4])
    live_covers = sum(1 for cover in covers if not cover[4])
    rows.append(f"cover points: {hit_covers} of {live_covers} hit")
    for name, line, label, count, skipped in covers:
        state = "excluded" if skipped else ("hit" if count else "MISSED")
        rows.append(f"  {name}:{line} {label} {state} ({count})")

    line_rate = percent(*total["lines"])
    branch_rate = percent(*total["branches"])
    verdict = line_rate >= args.min and branch_rate >= args.min and not errors
    rows.append("")
    for entry in exclusions:
        if not entry["used"]:
            rows.append(f"warning: {entry['where']}: exclusion matches no point")
    rows.extend(errors)
    rows.append(f"total lines {line_rate:.1f}%, branches {branch_rate:.1f}%, "
                f"required {args.min:.0f}%: {'PASS' if verdict else 'FAIL'}")

    with open(f"{args.out}/summary.txt", "w", encoding="utf-8") as summary:
        summary.write("\n".join(rows) + "\n")
    with open(f"{args.out}/missed.txt", "w", encoding="utf-8") as listing:
        listing.write("\n".join(missed) + "\n")
    print("\n".join(rows))
    return 0 if verdict else 1


def format_row(name, entry):
    lines_hit, lines_total = entry["lines"]
    branches_hit, branches_total = entry["branches"]
    return (f"{name:40} {lines_hit:>7}/{lines_total:<7} {percent(lines_hit, lines_total):6.1f} "
            f"{branches_hit:>7}/{branches_total:<7} {percent(branches_hit, branches_total):6.1f} "
            f"{entry['excluded']:>5}")


if __name__ == "__main__":
    sys.exit(main())
