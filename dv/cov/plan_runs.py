#!/usr/bin/env python3
import argparse
import sys

from cov_report import read_plan


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("plan", help="test plan with the cover point table")
    parser.add_argument("tests", help="test list")
    args = parser.parse_args()

    errors = []
    plan = read_plan(args.plan, errors)
    if errors:
        print("\n".join(errors), file=sys.stderr)
        return 1
    wanted = set(plan.values())

    # Every line of a planned test that is not marked xfail, in list order
    found = set()
    with open(args.tests, encoding="utf-8") as listing:
        for text in listing:
            fields = text.split("#", 1)[0].split()
            if len(fields) < 4 or (len(fields) >= 5 and fields[4] == "xfail"):
                continue
            name = fields[1] if fields[2] == "unit" else fields[2]
            if name in wanted:
                found.add(name)
                print(" ".join(fields[:4]))

    missing = sorted(wanted - found)
    if missing:
        print(f"planned tests without a run in {args.tests}: {' '.join(missing)}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
