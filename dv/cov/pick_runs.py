#!/usr/bin/env python3
import argparse
import collections
import os
import sys

from cov_report import excluded, parse_points, read_exclusions


def build_name(flist, top):
    return f"{flist[:-2].replace('/', '_')}-{top}"


def cpu_seconds(path):
    total = 0.0
    with open(path, encoding="utf-8") as timing:
        for text in timing:
            fields = text.split()
            numbers = [field for field in fields if field.replace(".", "", 1).isdigit()]
            total += float(numbers[0]) + float(numbers[1])
    return total


def read_runs(folders, exclusions, errors):
    """Hit points, cover points and CPU seconds of every run of the given coverage folders."""
    runs = {}
    builds = {}
    spans = {}
    for folder in folders:
        with open(os.path.join(folder, "runs.txt"), encoding="utf-8") as listing:
            for text in listing:
                flist, top, test, seed = text.split()
                build = build_name(flist, top)
                run = f"{build}-{test}-{seed}"
                dat = os.path.join(folder, "dat", f"{run}.dat")
                timing = os.path.join(folder, "log", f"{run}.time")
                build_timing = os.path.join(folder, "log", f"build-{build}.time")
                if not (os.path.exists(dat) and os.path.exists(timing)):
                    print(f"{run}: no coverage file or time in {folder}, left out",
                          file=sys.stderr)
                    continue
                points, point_spans = parse_points(dat, errors)
                spans.update(point_spans)
                hit = {point for point, count in points.items() if count}
                runs[run] = {"line": f"{flist} {top} {test} {seed}", "build": build,
                             "cost": cpu_seconds(timing), "hit": hit, "all": set(points)}
                if build not in builds and os.path.exists(build_timing):
                    builds[build] = cpu_seconds(build_timing)
    return runs, builds, spans


def measure(hit, every, spans, exclusions):
    lines = collections.defaultdict(lambda: True)
    branches = [0, 0]
    covers = set()
    for point in every:
        name, line, _column, kind, label = point
        if kind == "v_line":
            for number in spans[point]:
                if not excluded(exclusions, name, [number]):
                    lines[(name, number)] &= point in hit
        elif kind == "v_branch" and not excluded(exclusions, name, [line]):
            branches[1] += 1
            branches[0] += point in hit
        elif kind == "v_user" and point in hit:
            covers.add((name, label))
    line_rate = 100.0 * sum(lines.values()) / max(len(lines), 1)
    branch_rate = 100.0 * branches[0] / max(branches[1], 1)
    return line_rate, branch_rate, covers


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folders", nargs="+", help="coverage folders of make coverage runs")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--margin", type=float, default=2.0, help="percent above the target")
    args = parser.parse_args()

    errors = []
    exclusions, exclusion_errors = read_exclusions(args.exclusions)
    errors.extend(exclusion_errors)
    runs, builds, spans = read_runs(args.folders, exclusions, errors)
    if errors or not runs:
        print("\n".join(errors) or "no runs", file=sys.stderr)
        return 1
    every = set().union(*(run["all"] for run in runs.values()))
    _, _, wanted = measure(set().union(*(run["hit"] for run in runs.values())), every, spans,
                           exclusions)

    # GREEDY CHOICE
    # Cover points first, then lines and branches, each run weighed by its CPU seconds and those
    # of its model's build when no chosen run needs that model yet.
    chosen = []
    hit = set()
    goal = args.min + args.margin
    while True:
        line_rate, branch_rate, covers = measure(hit, every, spans, exclusions)
        if covers >= wanted and line_rate >= goal and branch_rate >= goal:
            break
        built = {runs[run]["build"] for run in chosen}
        best = None
        for run, entry in runs.items():
            if run in chosen:
                continue
            cost = entry["cost"] + (0 if entry["build"] in built else builds.get(entry["build"], 0))
            trial = hit | entry["hit"]
            if covers < wanted:
                gain = len(measure(trial, every, spans, exclusions)[2] - covers)
            else:
                trial_lines, trial_branches, _ = measure(trial, every, spans, exclusions)
                gain = max(trial_lines - line_rate, 0) + max(trial_branches - branch_rate, 0)
            if gain > 0 and (best is None or gain / cost > best[0]):
                best = (gain / cost, run)
        if best is None:
            print(f"no run adds to lines {line_rate:.1f}%, branches {branch_rate:.1f}%, "
                  f"{len(covers)} of {len(wanted)} cover points", file=sys.stderr)
            return 1
        chosen.append(best[1])
        hit |= runs[best[1]]["hit"]

    line_rate, branch_rate, covers = measure(hit, every, spans, exclusions)
    built = {runs[run]["build"] for run in chosen}
    run_cost = sum(runs[run]["cost"] for run in chosen)
    build_cost = sum(builds.get(build, 0) for build in built)
    for run in chosen:
        print(runs[run]["line"])
    print(f"# lines {line_rate:.1f}%, branches {branch_rate:.1f}%, {len(covers)} cover points, "
          f"runs {run_cost:.0f} s and builds {build_cost:.0f} s of CPU", file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
