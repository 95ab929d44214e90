#!/usr/bin/env python3
# ============================================================================
# rom_sig.py : expected signatures of ROM collars (interface spec, 17.1)
# ============================================================================
#
# The modes are listed in USAGE. WIDEST is the widest collar of the build, of
# any port type. M and the polynomial P are taken as the RTL takes them: M is
# sno_pkg::misr_width (WIDEST, at least MISR_MIN_W, rounded up to MISR_STEP)
# and P is the entry of M in the feedback table of rtl/sno_misr.sv. The MISR
# is zero before the first read, and the reads are the words 0 to n-1 and then
# n-1 to 0, each word D entering as S' = ((S << 1) mod 2^M) ^ (S[M-1] ? P : 0)
# ^ D, with no flip.
#
# A manifest names the ROM collars of a build, one a line, with # comments and
# image paths from the repository root:
#   widest <bits>
#   rom <name> <image> <depth> <width>
#
# Seeded images: x = SEED (32 bits, not zero) steps as xorshift32 (x ^= x << 13,
# x ^= x >> 17, x ^= x << 5, mod 2^32). Word k, in address order, joins the
# next ceil(WIDTH / 32) values, the first one least significant, cut to WIDTH.

import difflib
import os
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
USAGE = """usage:
  rom_sig.py sig IMAGE DEPTH WIDTH WIDEST  print the signature, M'h...
  rom_sig.py image DEPTH WIDTH SEED        print a seeded test image
  rom_sig.py gen MANIFEST...               write rtl/sno_rom_pkg.sv
  rom_sig.py check MANIFEST...             exit 1 if rtl/sno_rom_pkg.sv differs"""


def pkg_int(name):
    text = (ROOT / "rtl" / "sno_pkg.sv").read_text()
    return int(re.search(rf"localparam int unsigned {name} = (\d+);", text)[1])


def misr(widest):
    step, low = pkg_int("MISR_STEP"), pkg_int("MISR_MIN_W")
    if not pkg_int("MIN_WIDTH") <= widest <= pkg_int("MAX_WIDTH"):
        sys.exit(f"rom_sig: widest collar {widest} outside the widths of sno_pkg")
    m = (max(widest, low) + step - 1) // step * step
    table = re.findall(r"^\s*(\d+)\s*:\s*return\s+\d+'h([0-9a-fA-F_]+)\s*;",
                       (ROOT / "rtl" / "sno_misr.sv").read_text(), re.M)
    poly = {int(w): int(p.replace("_", ""), 16) for w, p in table}
    if m not in poly:
        sys.exit(f"rom_sig: sno_misr.sv has no polynomial for M = {m}")
    return m, poly[m]


# One word a line in address order, hexadecimal digits with no prefix, with
# blank lines and // comments ignored, as $readmemh reads them.
def read_image(path, depth, width):
    if not Path(path).is_file():
        sys.exit(f"{path}: no such image")
    words = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.split("//")[0].strip()
        if line and (not re.fullmatch(r"[0-9a-fA-F]+", line) or int(line, 16) >> width):
            sys.exit(f"{path}:{number}: not a hexadecimal word of {width} bits")
        words += [int(line, 16)] if line else []
    if len(words) != depth:
        sys.exit(f"{path}: {len(words)} words, the depth is {depth}")
    return words


def signature(words, m, poly):
    state = 0
    for word in words + words[::-1]:
        state = ((state << 1) & ((1 << m) - 1)) ^ (poly if state >> (m - 1) else 0) ^ word
    return state


def hex_const(value, bits):
    return f"{bits}'h{value:0{(bits + 3) // 4}x}"


def image(depth, width, seed):
    x, lines = seed & 0xFFFFFFFF, [f"// rom_sig.py image {depth} {width} {seed}"]
    if not x:
        sys.exit("rom_sig: the seed must not be zero modulo 2^32")
    for _ in range(depth):
        word = 0
        for chunk in range((width + 31) // 32):
            x ^= (x << 13) & 0xFFFFFFFF
            x ^= x >> 17
            x ^= (x << 5) & 0xFFFFFFFF
            word |= x << (32 * chunk)
        lines.append(f"{word & ((1 << width) - 1):0{(width + 3) // 4}x}")
    return "\n".join(lines) + "\n"


def constants(manifest):
    manifest, widest, roms = Path(manifest), None, []
    for number, line in enumerate(manifest.read_text().splitlines(), 1):
        fields = line.split("#")[0].split()
        if fields[:1] == ["widest"] and len(fields) == 2:
            widest = int(fields[1])
        elif fields[:1] == ["rom"] and len(fields) == 5 and re.fullmatch(r"[A-Za-z]\w*", fields[1]):
            roms.append((fields[1], fields[2], int(fields[3]), int(fields[4])))
        elif fields:
            sys.exit(f"{manifest}:{number}: expected 'widest BITS' or 'rom NAME IMAGE DEPTH WIDTH'")
    if widest is None or any(width > widest for *_, width in roms):
        sys.exit(f"{manifest}: no widest line, or a ROM wider than it")
    m, poly = misr(widest)
    prefix = manifest.stem.upper()
    terms = [f"x^{i}" if i > 1 else "x" if i else "1" for i in range(m, -1, -1)
             if (poly | 1 << m) >> i & 1]
    text = ["", f"  // {manifest.resolve().relative_to(ROOT).as_posix()}: M = {m} (widest collar {widest})",
            "  // " + " + ".join(terms)]
    for name, path, depth, width in roms:
        sig = signature(read_image(os.path.relpath(ROOT / path), depth, width), m, poly)
        text += [f"  // {path}, depth {depth}, width {width}",
                 f"  localparam logic [143:0] {prefix}_SIG_{name.upper()} = {hex_const(sig, 144)};"]
    return text


# One package holds the constants of every manifest, because sno_pkg builds
# the configurations from them.
def generate(manifests):
    out = ROOT / "rtl" / "sno_rom_pkg.sv"
    sources = " ".join(Path(m).resolve().relative_to(ROOT).as_posix() for m in manifests)
    text = ["// " + "=" * 76, "// sno_rom_pkg.sv : ROM signatures of the sweep builds", "// " + "=" * 76,
            "",
            "// GENERATED by rtl/builds/rom_sig.py from the manifests rtl/builds/*.roms",
            "// and the images they name. Do not edit: change a manifest or an image and",
            "// run python3 rtl/builds/rom_sig.py gen rtl/builds/*.roms. make lint fails",
            "// when this file differs from what the script makes of them.",
            "package sno_rom_pkg;"]
    for manifest in manifests:
        text += constants(manifest)
    text += ["", "endpackage"]
    return out, "\n".join(text) + "\n"


def main(argv):
    if argv[:1] == ["sig"] and len(argv) == 5:
        m, poly = misr(int(argv[4]))
        print(hex_const(signature(read_image(argv[1], int(argv[2]), int(argv[3])), m, poly), m))
    elif argv[:1] == ["image"] and len(argv) == 4:
        sys.stdout.write(image(int(argv[1]), int(argv[2]), int(argv[3], 0)))
    elif argv[:1] in (["gen"], ["check"]) and len(argv) > 1:
        out, text = generate(sorted(argv[1:]))
        old = out.read_text() if out.exists() else ""
        if argv[0] == "gen":
            out.write_text(text)
        elif old != text:
            diff = difflib.unified_diff(old.splitlines(True), text.splitlines(True), str(out), "rom_sig.py")
            sys.stdout.writelines(diff)
            print(f"rom_sig: {out.name} differs from the manifests and their images")
            return 1
        else:
            print(f"rom_sig: {out.name} matches the manifests and their images")
    else:
        sys.exit(USAGE)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
