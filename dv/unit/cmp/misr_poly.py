#!/usr/bin/env python3
# ============================================================================
# misr_poly.py : primitivity proof of the MISR polynomial table
# ============================================================================

import math
import random
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
RTL = ROOT / "rtl" / "sno_misr.sv"
SPEC = ROOT / "doc" / "interface.rst"
WIDTHS = set(range(32, 145, 16))

# ============================================================================
# GF(2) polynomials as integers, bit i the coefficient of x^i
# ============================================================================


def mulmod(a, b, f):
    degree = f.bit_length() - 1
    product = 0
    while b:
        if b & 1:
            product ^= a
        b >>= 1
        a <<= 1
        if a >> degree & 1:
            a ^= f
    return product


def powmod(a, exponent, f):
    result = 1
    while exponent:
        if exponent & 1:
            result = mulmod(result, a, f)
        a = mulmod(a, a, f)
        exponent >>= 1
    return result


def gcd(a, b):
    while b:
        while a and a.bit_length() >= b.bit_length():
            a ^= b << (a.bit_length() - b.bit_length())
        a, b = b, a
    return a


# ============================================================================
# Integer factoring
# ============================================================================


def is_prime(n):
    if n < 2:
        return False
    bases = (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37, 41)
    for p in bases:
        if n % p == 0:
            return n == p
    d, s = n - 1, 0
    while d % 2 == 0:
        d, s = d // 2, s + 1
    for a in bases:
        x = pow(a, d, n)
        if x in (1, n - 1):
            continue
        for _ in range(s - 1):
            x = x * x % n
            if x == n - 1:
                break
        else:
            return False
    return True


def rho(n):
    while True:
        c = random.randrange(1, n)
        x = y = random.randrange(2, n)
        d = 1
        while d == 1:
            x = (x * x + c) % n
            y = (y * y + c) % n
            y = (y * y + c) % n
            d = math.gcd(abs(x - y), n)
        if d != n:
            return d


def prime_factors(n):
    factors = set()
    for p in range(2, 10000):
        while n % p == 0:
            factors.add(p)
            n //= p
    pending = [n] if n > 1 else []
    while pending:
        m = pending.pop()
        if is_prime(m):
            factors.add(m)
        else:
            d = rho(m)
            pending += [d, m // d]
    return factors


# ============================================================================
# Primitivity
# ============================================================================


# Rabin's test, then the order of x must be exactly 2^M - 1.
def primitive(f):
    m = f.bit_length() - 1
    x = 0b10
    if powmod(x, 1 << m, f) != x:
        return False
    for q in prime_factors(m):
        if gcd(powmod(x, 1 << (m // q), f) ^ x, f) != 1:
            return False
    order = (1 << m) - 1
    return all(powmod(x, order // r, f) != 1 for r in prime_factors(order))


def text(f):
    terms = []
    for i in range(f.bit_length() - 1, -1, -1):
        if f >> i & 1:
            terms.append("1" if i == 0 else "x" if i == 1 else f"x^{i}")
    return " + ".join(terms)


# ============================================================================
# Tables
# ============================================================================


def rtl_table():
    table = {}
    for width, digits in re.findall(r"^\s*(\d+)\s*:\s*return\s+\d+'h([0-9a-fA-F_]+)\s*;",
                                    RTL.read_text(), re.M):
        table[int(width)] = (1 << int(width)) | int(digits.replace("_", ""), 16)
    return table


def spec_table():
    table = {}
    for width, terms in re.findall(r"^(\d+)\s+(x\^\d+(?: \+ x(?:\^\d+)?)* \+ 1)\s*$",
                                   SPEC.read_text(), re.M):
        f = 0
        for term in terms.split(" + "):
            f |= 1 if term == "1" else 2 if term == "x" else 1 << int(term[2:])
        table[int(width)] = f
    return table


def main():
    random.seed(1)
    table = rtl_table()
    spec = spec_table()
    if set(table) != WIDTHS:
        print(f"misr_poly: {RTL.name} has widths {sorted(table)}, expected {sorted(WIDTHS)}")
        return 1
    failed = 0
    for width in sorted(table):
        f = table[width]
        verdict = "primitive" if primitive(f) else "NOT PRIMITIVE"
        if spec.get(width) != f:
            verdict += ", differs from the specification"
        if verdict != "primitive":
            failed += 1
        print(f"M = {width:3d}  {text(f):32s} {verdict}")
    print(f"misr_poly: {len(table) - failed} of {len(table)} polynomials primitive and as specified")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
