#!/usr/bin/env python3
# ============================================================================
# cells_rpt.py : gatesyn cell report to cells by instance path
# ============================================================================

import re
import sys

HEADER     = re.compile(r"^=== (.+) ===$")
PORTS      = re.compile(r"^(\d+) +- +(ports|port bits)$")
CELLS      = re.compile(r"^(\d+) +(\d+(?:\.\d+)?) +cells$")
CELL_TYPE  = re.compile(r"^(\d+) +(\d+(?:\.\d+)?) +(\S+)$")
SUBMODULES = re.compile(r"^(\d+) +- +submodules$")
SUBMODULE  = re.compile(r"^(\d+) +- +(\S+)$")
AREA       = re.compile(r"^Chip area for (top )?module '\\?(.+)': \d+(\.\d+)?$")
SEQUENTIAL = re.compile(r"^of which used for sequential elements: .*$")
HIERARCHY  = "design hierarchy"

# Parameter variants (m__1a2b3c4d) and copies (m$v1, m$1)
VARIANT    = re.compile(r"(__[0-9a-f]{8})?(\$[^/]*)?$")


def fail(message):
    print(f"cells_rpt.py: {message}", file=sys.stderr)
    sys.exit(1)


def read_report(path):
    modules = {}
    top = None
    total = None
    section = None
    in_submodules = False

    with open(path) as report:
        for number, raw in enumerate(report, 1):
            line = raw.strip()
            where = f"{path}:{number}"
            if not line or SEQUENTIAL.match(line):
                continue

            match = HEADER.match(line)
            if match:
                if section is not None:
                    fail(f"{where}: section {section['name']} has no area line")
                section = {"name": match.group(1), "cells": None, "types": 0,
                           "expected": None, "children": []}
                in_submodules = False
                continue
            if section is None:
                fail(f"{where}: line outside a section: {line}")

            match = AREA.match(line)
            if match:
                name = match.group(2)
                if section["name"] == HIERARCHY:
                    if not match.group(1):
                        fail(f"{where}: hierarchy section ends without the top")
                    top = name
                    total = section["cells"]
                elif match.group(1) or name != section["name"]:
                    fail(f"{where}: area line of {name} in section {section['name']}")
                else:
                    modules[name] = section
                check_section(section, where)
                section = None
                continue

            if in_submodules:
                match = SUBMODULE.match(line)
                if match:
                    section["children"].append((match.group(2), int(match.group(1))))
                    continue
                fail(f"{where}: not a submodule line: {line}")

            match = PORTS.match(line)
            if match:
                continue
            match = CELLS.match(line)
            if match and section["cells"] is None:
                section["cells"] = int(match.group(1))
                continue
            match = SUBMODULES.match(line)
            if match:
                section["expected"] = int(match.group(1))
                in_submodules = True
                continue
            match = CELL_TYPE.match(line)
            if match and section["cells"] is not None:
                section["types"] += int(match.group(1))
                continue
            fail(f"{where}: line not understood: {line}")

    if section is not None:
        fail(f"{path}: section {section['name']} has no area line")
    if top is None or total is None:
        fail(f"{path}: no design hierarchy section with the top module")
    if top not in modules:
        fail(f"{path}: top module {top} has no section")
    return modules, top, total


def check_section(section, where):
    name = section["name"]
    if section["cells"] is None:
        fail(f"{where}: section {name} has no cell count")
    if name != HIERARCHY and section["types"] != section["cells"]:
        fail(f"{where}: cells of {name} add up to {section['types']}, not {section['cells']}")
    listed = sum(count for _, count in section["children"])
    if section["expected"] is not None and listed != section["expected"]:
        fail(f"{where}: {name} lists {listed} submodules, not {section['expected']}")


def base_name(module):
    return VARIANT.sub("", module, count=1)


def main():
    if len(sys.argv) != 2:
        fail("usage: cells_rpt.py cells.rpt")
    try:
        modules, top, total = read_report(sys.argv[1])
    except OSError as error:
        fail(str(error))

    # Instances from the top
    paths = {}
    stack = [(top, base_name(top), 1)]
    while stack:
        module, path, copies = stack.pop()
        if module not in modules:
            fail(f"submodule {module} has no section")
        if path.count("/") > len(modules):
            fail(f"{module} instantiates itself")
        paths[path] = paths.get(path, 0) + copies * modules[module]["cells"]
        for child, count in modules[module]["children"]:
            stack.append((child, f"{path}/{base_name(child)}", copies * count))

    counted = sum(paths.values())
    if counted != total:
        fail(f"instances add up to {counted} cells, the report has {total}")

    # Total, then cells by path
    print(f"total {total}")
    for path in sorted(paths):
        print(f"{path} {paths[path]}")


if __name__ == "__main__":
    main()
