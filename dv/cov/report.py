#!/usr/bin/env python3
# ============================================================================
# report.py : merge coverage data and check it against the targets
# ============================================================================

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict

TARGET = 90.0
RTL_DIR = "rtl/"

# ============================================================================
# Exclusions
# ============================================================================


def table_rows(path):
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if text and not text.startswith("#"):
                yield number, text.split(None, 2)


def read_exclusions(path):
    entries = []
    bad = False
    for number, fields in table_rows(path):
        if len(fields) < 3 or fields[0] not in ("file", "guard", "lines", "branch", "text", "bin"):
            print(f"{path}:{number}: needs a kind, a target and a reason")
            bad = True
            continue
        entries.append({"kind": fields[0], "target": fields[1], "reason": fields[2],
                        "where": f"{path}:{number}", "used": 0})
    return entries, bad


def read_shortfall(path):
    floor = {}
    known_misses = {}
    bad = False
    for number, fields in table_rows(path):
        if fields[0] in ("lines", "branches") and len(fields) >= 2 and \
                re.fullmatch(r"\d+(\.\d+)?", fields[1]):
            floor[fields[0]] = float(fields[1])
        elif fields[0] == "bin" and len(fields) == 3:
            known_misses[fields[1]] = f"{path}:{number}"
        else:
            print(f"{path}:{number}: needs lines or branches and a figure, or bin, name and reason")
            bad = True
    return floor, known_misses, bad


def line_range(target):
    name, _, span = target.partition(":")
    first, _, last = span.partition("-")
    return name, int(first), int(last or first)


class Excluder:
    def __init__(self, entries):
        self.entries = entries
        self.sources = {}
        self.regions = {}

    def source_line(self, name, number):
        if name not in self.sources:
            with open(name, errors="replace") as handle:
                self.sources[name] = handle.read().splitlines()
        lines = self.sources[name]
        return lines[number - 1] if 0 < number <= len(lines) else ""

    def guarded(self, name, macro):
        key = (name, macro)
        if key not in self.regions:
            self.source_line(name, 1)
            self.regions[key] = []
            first = None
            for number, text in enumerate(self.sources[name], 1):
                if re.match(rf"\s*`ifndef\s+{macro}\b", text):
                    first = number
                elif first and re.match(r"\s*`endif", text):
                    self.regions[key].append((first, number))
                    first = None
        return self.regions[key]

    def match(self, name, number, branch):
        for entry in self.entries:
            kind, target = entry["kind"], entry["target"]
            hit = False
            if kind == "file":
                hit = name == target
            elif kind == "guard":
                hit = any(first <= number <= last for first, last in self.guarded(name, target))
            elif kind == "lines" or (kind == "branch" and branch):
                file_name, first, last = line_range(target)
                hit = name == file_name and first <= number <= last
            elif kind == "text":
                hit = re.search(target, self.source_line(name, number)) is not None
            if hit:
                entry["used"] += 1
                return True
        return False

# ============================================================================
# Coverage data
# ============================================================================


def read_points(path):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors="replace") as handle:
        for text in handle:
            found = pattern.match(text.rstrip("\n"))
            if not found:
                continue
            fields = {}
            for item in found.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            points.append((fields, int(found.group(2))))
    return points


def source_lines(fields):
    numbers = []
    for span in fields.get("S", fields.get("l", "")).split(","):
        if "-" in span:
            first, last = span.split("-")
            numbers.extend(range(int(first), int(last) + 1))
        elif span:
            numbers.append(int(span))
    return numbers


def tally_points(path):
    """Line, branch and bin counts of one data file, merged over instances."""
    lines = defaultdict(int)
    branches = defaultdict(int)
    bins = defaultdict(int)
    for fields, count in read_points(path):
        kind = fields.get("t")
        if kind == "covergroup":
            bins[fields["h"]] += count
            continue
        name = os.path.relpath(fields.get("f", ""))
        if not name.startswith(RTL_DIR) or kind not in ("line", "branch"):
            continue
        if kind == "line":
            for number in source_lines(fields):
                lines[(name, number)] = max(lines[(name, number)], count)
        if fields.get("o") != "block":
            key = (name, int(fields["l"]), fields.get("n"), fields.get("o"))
            branches[key] += count
    return lines, branches, bins


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0

# ============================================================================
# Main
# ============================================================================


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--xfail", default="", help="tests whose failure is known")
    parser.add_argument("--shortfall", default="", help="known shortfall against the targets")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()
    status = 0

    # Tests to merge. A test without a result did not run, for example
    # because its testbench failed to build.
    known = set(args.xfail.split())
    merged_inputs = []
    for name in args.tests:
        result = os.path.join(args.build, "test", name + ".result")
        data = os.path.join(args.build, "vtest", name + ".dat")
        verdict = open(result).read().split("|")[0].strip() if os.path.isfile(result) else "not run"
        if verdict == "pass" and os.path.isfile(data):
            merged_inputs.append(data)
            continue
        reason = verdict if verdict != "pass" else "no coverage data"
        if name in known and verdict != "pass":
            print(f"  not merged  {name:36s} {reason} (xfail)")
        else:
            print(f"  not merged  {name:36s} {reason}")
            status = 1
    print(f"coverage: {len(merged_inputs)} of {len(args.tests)} tests merged")
    if not merged_inputs:
        print("coverage: no coverage data")
        return 1

    merged = os.path.join(args.build, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + merged_inputs, check=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.build, "annotate"), merged],
                   check=True, stdout=subprocess.DEVNULL)

    entries, bad = read_exclusions(args.exclusions)
    if bad:
        status = 1
    excluder = Excluder(entries)

    # Lines and branches of the RTL, merged over instances
    lines, branches, bins = tally_points(merged)

    totals = defaultdict(lambda: [0, 0, 0, 0, 0])
    for (name, number), count in lines.items():
        if excluder.match(name, number, False):
            totals[name][4] += 1
            continue
        totals[name][0] += count > 0
        totals[name][1] += 1
    for (name, number, _, _), count in branches.items():
        if excluder.match(name, number, True):
            totals[name][4] += 1
            continue
        totals[name][2] += count > 0
        totals[name][3] += 1

    # Per-file table
    print(f"  {'file':32s} {'lines':>15s} {'branches':>15s} {'excluded':>9s}")
    for name in sorted(totals, key=lambda file_name: percent(*totals[file_name][0:2])):
        line_hit, line_all, branch_hit, branch_all, excluded = totals[name]
        print(f"  {name:32s} {line_hit:5d}/{line_all:<5d}{percent(line_hit, line_all):5.1f}%"
              f" {branch_hit:5d}/{branch_all:<5d}{percent(branch_hit, branch_all):5.1f}% {excluded:9d}")
    line_hit = sum(value[0] for value in totals.values())
    line_all = sum(value[1] for value in totals.values())
    branch_hit = sum(value[2] for value in totals.values())
    branch_all = sum(value[3] for value in totals.values())

    # Cover points
    missed = []
    excluded_bins = []
    for name in sorted(bins):
        if bins[name] > 0:
            continue
        entry = next((item for item in entries if item["kind"] == "bin" and item["target"] == name), None)
        if entry:
            entry["used"] += 1
            excluded_bins.append(name)
        else:
            missed.append(name)
    hit_bins = sum(1 for count in bins.values() if count > 0)
    print(f"  cover points: {hit_bins} of {len(bins)} hit, {len(excluded_bins)} excluded, {len(missed)} missed")
    for name in missed:
        print(f"    missed    {name}")
    for name in excluded_bins:
        print(f"    excluded  {name}")

    for entry in entries:
        if not entry["used"]:
            print(f"  {entry['where']}: exclusion matches nothing: {entry['kind']} {entry['target']}")

    line_figure = percent(line_hit, line_all)
    branch_figure = percent(branch_hit, branch_all)
    print(f"coverage: lines {line_figure:.1f}% branches {branch_figure:.1f}%")
    if line_figure >= TARGET and branch_figure >= TARGET and not missed:
        print(f"coverage: targets met ({TARGET:.0f}% lines and branches, every cover point)")
        return status

    # Below the targets, the run passes only within the known shortfall:
    # no figure under its recorded floor and no missed bin that is not listed
    print(f"coverage: targets not met ({TARGET:.0f}% lines and branches, every cover point)")
    if not args.shortfall:
        print("coverage: no known shortfall, so the missed targets fail the run")
        return 1
    floor, known_misses, bad = read_shortfall(args.shortfall)
    if bad:
        print("coverage: the known shortfall does not parse, so the missed targets fail the run")
        return 1
    for kind, figure in (("lines", line_figure), ("branches", branch_figure)):
        if figure < TARGET and round(figure, 1) < floor.get(kind, TARGET):
            print(f"coverage: {kind} {figure:.1f}% fell below the known shortfall of {floor.get(kind, TARGET):.1f}%")
            status = 1
    for name in missed:
        if name not in known_misses:
            print(f"coverage: {name} missed and not in the known shortfall")
            status = 1
    for name, where in known_misses.items():
        if name not in missed:
            print(f"  {where}: {name} is no longer missed, drop it from the shortfall")
    if status == 0:
        print(f"coverage: within the known shortfall ({args.shortfall}, doc/known_issues.rst)")
    return status


if __name__ == "__main__":
    sys.exit(main())
