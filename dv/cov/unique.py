#!/usr/bin/env python3
# ============================================================================
# unique.py : coverage that only one test reaches
# ============================================================================

import argparse
import os
import sys
from collections import defaultdict

from report import Excluder, read_exclusions, tally_points


def hit_points(path, excluder):
    lines, branches, bins = tally_points(path)
    hit = set()
    for (name, number), count in lines.items():
        if count and not excluder.match(name, number, False):
            hit.add(("line", f"{name}:{number}"))
    for (name, number, column, text), count in branches.items():
        if count and not excluder.match(name, number, True):
            hit.add(("branch", f"{name}:{number} {text} {column}"))
    for name, count in bins.items():
        if count:
            hit.add(("bin", name))
    return hit


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--check", action="append", default=[],
                        help="test whose unique points are listed, may be repeated")
    parser.add_argument("--group", action="store_true",
                        help="take the checked tests as one group, as when all are left out")
    parser.add_argument("tests", nargs="+", help="every test of the merge")
    args = parser.parse_args()

    entries, bad = read_exclusions(args.exclusions)
    if bad:
        return 1
    excluder = Excluder(entries)

    # Points reached by each test
    reached = {}
    for name in args.tests:
        data = os.path.join(args.build, "vtest", name + ".dat")
        if not os.path.isfile(data):
            print(f"unique: no coverage data for {name} ({data})")
            return 1
        reached[name] = hit_points(data, excluder)

    checked = args.check or args.tests
    missing = [name for name in checked if name not in reached]
    if missing:
        print(f"unique: not among the merged tests: {' '.join(missing)}")
        return 1
    groups = [checked] if args.group else [[name] for name in checked]

    # Points of each checked test, or group, that no other test reaches
    for group in groups:
        own = set()
        others = set()
        for name, points in reached.items():
            if name in group:
                own |= points
            else:
                others |= points
        alone = sorted(own - others)
        counts = defaultdict(int)
        for kind, _ in alone:
            counts[kind] += 1
        print(f"{' '.join(group)}: {len(own)} points reached, {len(alone)} by no other test"
              f" ({counts['line']} lines, {counts['branch']} branches, {counts['bin']} bins)")
        for kind, text in alone:
            print(f"  {kind:6s} {text}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
