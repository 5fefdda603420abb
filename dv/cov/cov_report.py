#!/usr/bin/env python3
import argparse
import collections
import hashlib
import re
import sys

RTL_PREFIX = "rtl/"


def parse_points(path, errors):
    points = collections.defaultdict(int)
    spans = {}
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("# "):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                errors.append(f"{path}:{number}: unparsed line")
                continue
            key, count = match.groups()
            fields = dict(item.split("\x02", 1) for item in key.split("\x01")[1:]
                          if "\x02" in item)
            name = fields.get("f", "")
            if not name.startswith(RTL_PREFIX):
                continue
            kind = fields.get("page", "").split("/", 1)[0]
            point = (name, int(fields.get("l", 0)), fields.get("n", ""), kind, fields.get("o", ""))

            # Specializations and instances of one module share a point.
            points[point] += int(count)
            spans[point] = expand_lines(fields.get("S", ""), point[1])
    if not points:
        errors.append(f"{path}: no point of rtl/")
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


def span_digest(lines):
    """Digest of source lines, blind to changes of white space."""
    body = "\n".join(" ".join(line.split()) for line in lines)
    return hashlib.sha1(body.encode("utf-8")).hexdigest()[:12]


def anchor_row(location, reason):
    """An exclusion row for the given FILE:FIRST-LAST of the present source."""
    name, numbers = location.rsplit(":", 1)
    first, _, last = numbers.partition("-")
    first = int(first)
    last = int(last) if last else first
    with open(name, encoding="utf-8") as source:
        lines = source.read().splitlines()
    span = lines[first - 1:last]
    return "\t".join([name, f"{first}-{last}", span_digest(span), span[0].strip(), reason])


def read_exclusions(path):
    """Exclusions placed by their text.

    A row names the lines where they were last seen, a digest of those lines and the text of the
    first. The rows are placed where that text begins a span of the same length and digest, so
    that lines that only moved stay excluded and a changed span is reported and not applied.
    """
    exclusions = []
    errors = []
    sources = {}
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            where = f"{path}:{number}"
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.rstrip("\n").split("\t")
            match = re.fullmatch(r"(\d+)-(\d+)", fields[1]) if len(fields) == 5 else None
            if not match or len(fields[4].split()) < 3:
                errors.append(f"{where}: an exclusion needs a file, its lines, a digest, the "
                              "text of its first line and a reason, separated by tabs")
                continue
            name, _, digest, anchor, reason = fields
            seen_first, seen_last = int(match.group(1)), int(match.group(2))
            length = seen_last - seen_first + 1
            if name not in sources:
                try:
                    with open(name, encoding="utf-8") as source:
                        sources[name] = source.read().splitlines()
                except OSError as error:
                    sources[name] = None
                    errors.append(f"{where}: {name}: {error.strerror}")
            lines = sources[name]
            if lines is None:
                continue

            # The span that begins with the anchor and has the digest, nearest the lines seen
            places = [index + 1 for index, line in enumerate(lines)
                      if line.strip() == anchor.strip() and
                      span_digest(lines[index:index + length]) == digest]
            if not places:
                errors.append(f"{where}: STALE exclusion of {name}:{seen_first}-{seen_last}, "
                              "no span of its length begins with its text and has its digest, "
                              "so it is not applied")
                continue
            if len(places) > 1 and seen_first not in places:
                errors.append(f"{where}: exclusion of {name}:{seen_first}-{seen_last} matches "
                              f"lines {', '.join(map(str, places))}, so it is not applied")
                continue
            first = seen_first if seen_first in places else places[0]
            exclusions.append({"file": name, "first": first, "last": first + length - 1,
                               "reason": reason, "used": 0, "where": where,
                               "seen": (seen_first, seen_last)})
    return exclusions, errors


def excluded(exclusions, name, lines):
    for entry in exclusions:
        if entry["file"] == name and any(entry["first"] <= line <= entry["last"] for line in lines):
            entry["used"] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def read_plan(path, errors):
    """Cover points of the test plan's table: point name to the test meant to hit it."""
    rows = []
    inside = False
    try:
        lines = open(path, encoding="utf-8").read().splitlines()
    except OSError as error:
        errors.append(f"{path}: {error.strerror}")
        return {}
    for number, text in enumerate(lines):
        heading = number + 1 < len(lines) and re.fullmatch(r"=+", lines[number + 1] or "-")
        if heading:
            inside = text.strip() == "Cover points"
            continue
        if not inside:
            continue
        if text.startswith("   * - "):
            rows.append([text[7:].strip()])
        elif text.startswith("     - ") and rows:
            rows[-1].append(text[7:].strip())
        elif text.startswith("       ") and rows and text.strip():
            rows[-1][-1] += " " + text.strip()
    plan = {}
    for row in rows[1:]:
        if len(row) != 3:
            errors.append(f"{path}: cover point row {row[0]} has {len(row)} cells, not 3")
            continue
        name, test = row[0].strip("`"), row[2].strip("`")
        if name in plan:
            errors.append(f"{path}: cover point {name} is listed twice")
        plan[name] = test
    if not plan:
        errors.append(f"{path}: no cover point table under 'Cover points'")
    return plan


def read_tests(path):
    tests = set()
    with open(path, encoding="utf-8") as listing:
        for text in listing:
            fields = text.split("#", 1)[0].split()
            if len(fields) >= 4 and (len(fields) < 5 or fields[4] != "xfail"):
                tests.add(fields[1] if fields[2] == "unit" else fields[2])
    return tests


def cover_name(name, label):
    return f"{name.rsplit('/', 1)[-1][:-3]}.{label}"


def covers_by_run(listing, errors):
    """Runs that hit each cover point, from the coverage file of every run."""
    hits = collections.defaultdict(list)
    with open(listing, encoding="utf-8") as paths:
        names = [path.strip() for path in paths if path.strip()]
    for path in sorted(names):
        run = path.rsplit("/", 1)[-1][:-4]
        run_errors = []
        points, _ = parse_points(path, run_errors)
        errors.extend(run_errors)
        for (name, _line, _column, kind, label), count in points.items():
            if kind == "v_user" and count:
                hits[cover_name(name, label)].append(run)
    return hits


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged", nargs="?")
    parser.add_argument("--exclusions")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--out")
    parser.add_argument("--plan", help="test plan with the cover point table")
    parser.add_argument("--tests", help="test list")
    parser.add_argument("--runs", help="file listing the runs' coverage files, to list their hits")
    parser.add_argument("--anchor", nargs=2, metavar=("FILE:FIRST-LAST", "REASON"),
                        help="print the exclusion row for these lines of the present source")
    args = parser.parse_args()
    if args.anchor:
        print(anchor_row(*args.anchor))
        return 0
    if not (args.merged and args.exclusions and args.out and args.plan and args.tests):
        parser.error("the coverage file, --exclusions, --out, --plan and --tests are required")

    errors = []
    points, spans = parse_points(args.merged, errors)
    exclusions, exclusion_errors = read_exclusions(args.exclusions)
    errors.extend(exclusion_errors)
    plan = read_plan(args.plan, errors)
    tests = read_tests(args.tests)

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

    # UNITS
    # A file belongs to the unit whose file name is the shortest prefix of its own. The texture
    # unit's parts have names of their own, and the shared blocks count as one.
    units = collections.defaultdict(lambda: {"lines": [0, 0], "branches": [0, 0], "excluded": 0})
    stems = {name[len(RTL_PREFIX):-3] for name in files}
    for name, entry in files.items():
        stem = name[len(RTL_PREFIX):-3]
        if "/" in stem:
            unit = stem.split("/", 1)[0]
        elif stem.startswith("chr_tex_"):
            unit = "chr_tex_unit"
        else:
            unit = min((other for other in stems if stem == other or stem.startswith(other + "_")),
                       key=len)
        for metric in ("lines", "branches"):
            units[unit][metric][0] += entry[metric][0]
            units[unit][metric][1] += entry[metric][1]
        units[unit]["excluded"] += entry["excluded"]
    rows.append("")
    rows.append(f"{'unit':40} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6} {'excl':>5}")
    rows.append("-" * len(header))
    for unit in sorted(units):
        rows.append(format_row(unit, units[unit]))

    # COVER POINTS
    # Every point must be in the test plan with the test meant to hit it, and must be hit.
    rows.append("")
    by_run = covers_by_run(args.runs, errors) if args.runs else {}
    seen = set()
    missed_covers = 0
    for name, line, label, count, skipped in covers:
        point = cover_name(name, label)
        seen.add(point)
        test = plan.get(point)
        if skipped:
            state = "excluded"
        elif test is None:
            state = "NOT IN THE TEST PLAN"
            errors.append(f"cover point {point} ({name}:{line}) has no test in the test plan")
        elif count:
            state = f"hit ({count}), planned in {test}"
        else:
            state = f"MISSED, planned in {test}"
            missed_covers += 1
        if test is not None and test not in tests:
            errors.append(f"cover point {point}: its test {test} is not in the test list")
        runs = by_run.get(point, [])
        first = f", first hit in {runs[0]}" if runs else ""
        rows.append(f"  {point} ({name}:{line}): {state}{first}")
    for point in sorted(set(plan) - seen):
        errors.append(f"cover point {point} of the test plan is not in the coverage data")
    live_covers = sum(1 for cover in covers if not cover[4])
    hit_covers = sum(1 for cover in covers if not cover[4] and cover[3])
    rows.insert(len(rows) - len(covers), f"cover points: {hit_covers} of {live_covers} hit")
    if args.runs:
        with open(f"{args.out}/covers_by_run.txt", "w", encoding="utf-8") as listing:
            for point in sorted(by_run):
                listing.write(f"{point} {' '.join(by_run[point])}\n")

    line_rate = percent(*total["lines"])
    branch_rate = percent(*total["branches"])
    rows.append("")
    for entry in exclusions:
        if entry["first"] != entry["seen"][0]:
            rows.append(f"note: {entry['where']}: exclusion of {entry['file']}:"
                        f"{entry['seen'][0]}-{entry['seen'][1]} moved to lines "
                        f"{entry['first']}-{entry['last']}")
        if not entry["used"]:
            errors.append(f"{entry['where']}: exclusion of {entry['file']}:{entry['first']}-"
                          f"{entry['last']} matches no point")
    verdict = (line_rate >= args.min and branch_rate >= args.min and not errors and
               missed_covers == 0 and live_covers > 0)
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
