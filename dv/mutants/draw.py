#!/usr/bin/env python3
# ============================================================================
# draw.py : draw one-line RTL faults into mutants.tsv
# ============================================================================

import argparse
import hashlib
import random
import re
import subprocess
import sys
from pathlib import Path

TABLE = Path("dv/mutants/mutants.tsv")
TESTS = Path("dv/tests.list")
UNITS = Path("dv/mutants/units.list")
SOURCE = Path("build/mutants/random_source")
SEED = "sinoite-mbist-mutants"

HEADER = """\
# Deliberate test bugs. Each row is a one-line fault that make mutants plants
# in a copy of rtl/ (build/mutants/<id>/), never in rtl/ itself, to check that
# the named test fails on it. Rows are drawn by draw.py and only added. A row
# is removed only when it no longer builds or its line is gone. Status is
# drawn, killed or survived, or waived or equivalent followed by the reason.
"""
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "test", "status", "old", "new"]

# ============================================================================
# Operators
# ============================================================================

# Each operator is a pattern and its replacement, applied to one occurrence.
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("bitand_to_or", r"(?<![&~])&(?![&=])", "|"),
    ("bitor_to_and", r"(?<![|~])\|(?![|=])", "&"),
    ("plus_to_minus", r"(?<![+])\+(?![+:=])", "-"),
    ("minus_to_plus", r"(?<![-])-(?![-:=>])", "+"),
    ("lt_to_le", r"(?<![<])<(?![<=])", "<="),
    ("gt_to_ge", r"(?<![->=])>(?![>=])", ">="),
    ("swap_constant", r"1'b[01]|(?<![\w'])'[01]\b", None),
    ("invert_condition", r"\bif\s*\(", None),
    ("drop_term", r"\s*(&&|\|\||&|\||\^|\+)\s*[!~]?[A-Za-z_][\w.]*(\[[^\]]*\])*(?=\s*[;)])", ""),
]
ARITHMETIC = {"plus_to_minus", "minus_to_plus", "lt_to_le", "gt_to_ge"}

SKIP_START = re.compile(
    r"^((module|endmodule|import|input|output|inout|parameter|localparam|typedef|"
    r"logic|wire|reg|bit|int|integer|genvar|function|endfunction|task|endtask|"
    r"for|generate|endgenerate|end|begin|always_ff|always_comb|always_latch)\b|[`.)#$])"
)
ASSERTION = re.compile(r"\b(assert|assume|cover|property|sequence|disable\s+iff)\b|\|->|\|=>|##")
CONTROL = re.compile(
    r"^(else\s+)?if\b|^(unique\s+|priority\s+)?case[zx]?\b|^default\s*:|"
    r"^[A-Z][A-Z0-9_]*(\s*,\s*[A-Z][A-Z0-9_]*)*\s*:|state|fsm"
)


def code_part(text):
    return text.split("//", 1)[0]


def inside_brackets(text, position):
    return text.count("[", 0, position) > text.count("]", 0, position)


def occurrences(name, pattern, text):
    code = code_part(text)
    found = []
    for match in re.finditer(pattern, code):
        if name in ARITHMETIC and inside_brackets(code, match.start()):
            continue
        found.append(match)
    return found


def closing_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def mutate(name, replacement, text, match):
    start, end = match.span()
    if name == "swap_constant":
        old = match.group(0)
        new = old[:-1] + ("1" if old[-1] == "0" else "0")
        return text[:start] + new + text[end:]
    if name == "invert_condition":
        open_paren = end - 1
        close = closing_paren(text, open_paren)
        if close < 0:
            return None
        condition = text[open_paren + 1 : close]
        return text[: open_paren + 1] + "!(" + condition + ")" + text[close:]
    return text[:start] + replacement + text[end:]


# ============================================================================
# Candidate lines
# ============================================================================


def candidates(path):
    lines = path.read_text().splitlines()
    in_module = False
    in_assertion = False
    guard_depth = 0
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        if re.match(r"^module\b", stripped):
            in_module = True
            continue
        if re.match(r"^endmodule\b", stripped):
            in_module = False
        if re.match(r"^`ifn?def\s+SYNTHESIS\b", stripped) or guard_depth and stripped.startswith("`if"):
            guard_depth += 1
        elif guard_depth and stripped.startswith("`endif"):
            guard_depth -= 1
            continue
        if ASSERTION.search(stripped):
            in_assertion = True
        if in_assertion:
            if re.search(r";\s*(//.*)?$|\bend(property|sequence)\b", stripped):
                in_assertion = False
            continue
        if not in_module or guard_depth or not stripped or stripped.startswith("//"):
            continue
        # Reset branches are left out because every test kills them at once.
        body = re.sub(r"^end\s+(?=else\b)", "", stripped)
        if SKIP_START.match(body) or re.search(r"\$(display|error|fatal|warning|info)|rst", body):
            continue
        operators = [name for name, pattern, _ in OPERATORS if occurrences(name, pattern, text)]
        if operators:
            # A line that only sets or clears a flag counts as control.
            expression = set(operators) - {"swap_constant", "invert_condition"}
            kind = "control" if CONTROL.search(body) or not expression else "datapath"
            yield number, text, kind, operators


def unit_of(path, enabled):
    unit = "_".join(path.stem.split("_")[:2])
    if unit in enabled:
        return unit
    # A shared file (sno_bg.sv, sno_misr.sv) goes to the smallest enabled unit
    # whose file list holds it, so that its rows run in make mutants.
    owners = []
    for name in enabled:
        file_list = Path(f"rtl/{name}.f")
        if file_list.exists():
            entries = file_list.read_text().split()
            if str(path) in entries:
                owners.append((len(entries), name))
    return min(owners)[1] if owners else unit


def test_for(unit, tests):
    for name, file_list in tests:
        if file_list.startswith(f"dv/unit/{unit}/"):
            return name
    for name, _ in tests:
        if name.startswith(unit) or name.startswith(unit.removeprefix("sno_")):
            return name
    return "-"


def changed_lines(path, revision, ignore_space=False):
    tracked = subprocess.run(["git", "ls-files", "--error-unmatch", str(path)],
                             capture_output=True).returncode == 0
    if not tracked:
        return None
    # Hunks of the working tree against the revision, new side only
    options = ["-w"] if ignore_space else []
    diff = subprocess.run(
        ["git", "diff", "--no-color", "--no-ext-diff", "-U0", *options, revision, "--", str(path)],
        capture_output=True, text=True, check=True,
    ).stdout
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        start = int(match.group(1))
        count = 1 if match.group(2) is None else int(match.group(2))
        lines.update(range(start, start + count))
    return lines


# ============================================================================
# Draw
# ============================================================================


def shuffle(lines, count, seed):
    if not lines or count <= 0:
        return []
    SOURCE.parent.mkdir(parents=True, exist_ok=True)
    with SOURCE.open("wb") as stream:
        block = hashlib.sha256(seed.encode()).digest()
        for _ in range(1 << 15):
            stream.write(block)
            block = hashlib.sha256(block).digest()
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={SOURCE}"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True,
    )
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser(description="Append drawn mutants to the table.")
    parser.add_argument("count", type=int, nargs="?", default=30)
    parser.add_argument("--exclude", action="append", default=[], help="file to leave out")
    parser.add_argument("--since", metavar="REVISION",
                        help="draw only lines added or changed since this revision")
    parser.add_argument("--ignore-space", action="store_true",
                        help="with --since, leave out lines changed in white space only")
    parser.add_argument("--table", type=Path, default=TABLE, help="table to append to")
    parser.add_argument("--pool", action="store_true",
                        help="print the candidate counts and leave the table alone")
    args = parser.parse_args()
    if args.since and subprocess.run(
            ["git", "rev-parse", "--verify", "--quiet", f"{args.since}^{{commit}}"],
            capture_output=True).returncode != 0:
        sys.exit(f"draw.py: {args.since} is not a revision")

    table_path = args.table
    rows = []
    if table_path.exists():
        for text in table_path.read_text().splitlines():
            if text and not text.startswith("#"):
                rows.append(dict(zip(COLUMNS, text.split("\t"))))
    taken = {(row["file"], row["old"].strip()) for row in rows}
    draw_seed = f"{SEED}-{len(rows)}"

    tests = []
    if TESTS.exists():
        for text in TESTS.read_text().splitlines():
            fields = text.split()
            if fields and not fields[0].startswith("#") and len(fields) >= 2:
                tests.append((fields[0], fields[1]))

    enabled = []
    if UNITS.exists():
        enabled = [text.strip() for text in UNITS.read_text().splitlines()
                   if text.strip() and not text.startswith("#")]

    pool = {"control": [], "datapath": []}
    details = {}
    per_file = {}
    for path in sorted(Path("rtl").glob("*.sv")):
        if path.name.endswith("_pkg.sv") or str(path) in args.exclude:
            continue
        changed = changed_lines(path, args.since, args.ignore_space) if args.since else None
        for number, text, kind, operators in candidates(path):
            if (str(path), text.strip()) in taken:
                continue
            if changed is not None and number not in changed:
                continue
            per_file.setdefault(str(path), {"control": 0, "datapath": 0})[kind] += 1
            key = f"{path}:{number}"
            pool[kind].append(key)
            details[key] = (path, number, text, kind, operators)

    if args.pool:
        for name, counts in per_file.items():
            print(f"{name:28} {counts['control']:4} control {counts['datapath']:4} datapath")
        print(f"{'total':28} {len(pool['control']):4} control {len(pool['datapath']):4} datapath")
        return

    half = args.count // 2
    control = shuffle(pool["control"], half, draw_seed + "-control")
    datapath = shuffle(pool["datapath"], args.count - len(control), draw_seed + "-datapath")
    if len(control) < half:
        rest = [key for key in pool["control"] if key not in control]
        control += shuffle(rest, half - len(control), draw_seed + "-control-more")
    drawn = control + datapath
    if len(drawn) < args.count:
        print(f"draw.py: only {len(drawn)} candidate lines", file=sys.stderr)

    chooser = random.Random(draw_seed)
    added = []
    next_id = 1 + max([int(row["id"].lstrip("M")) for row in rows] or [0])
    for key in drawn:
        path, number, text, kind, operators = details[key]
        new = None
        for name in chooser.sample(operators, len(operators)):
            pattern, replacement = next((p, r) for n, p, r in OPERATORS if n == name)
            match = chooser.choice(occurrences(name, pattern, text))
            new = mutate(name, replacement, text, match)
            if new and new != text:
                break
        if not new or new == text:
            continue
        unit = unit_of(path, enabled)
        added.append([f"M{next_id:02d}", unit, str(path), str(number), kind, name,
                      test_for(unit, tests), "drawn", text, new])
        next_id += 1

    new_table = not table_path.exists() or table_path.stat().st_size == 0
    with table_path.open("a") as table:
        if new_table:
            table.write(HEADER + "# " + "\t".join(COLUMNS) + "\n")
        for row in added:
            table.write("\t".join(row) + "\n")
    print(f"draw.py: {len(added)} rows added to {table_path}")


if __name__ == "__main__":
    main()
