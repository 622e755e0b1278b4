#!/usr/bin/env python3
"""Write rtl/ecc/dorl_ecc_tbl_pkg.sv, the constant tables of the data word code."""

import argparse
import sys
from pathlib import Path

FIELD_BITS = 9
FIELD_ORDER = (1 << FIELD_BITS) - 1
PRIMITIVE_POLY = 0x211  # x^9 + x^4 + 1
WORD_BITS = 256
BCH_CHECK_BITS = 18
BCH_BITS = WORD_BITS + BCH_CHECK_BITS


def gf_mul(a, b):
    product = 0
    while b:
        if b & 1:
            product ^= a
        b >>= 1
        a <<= 1
        if a >> FIELD_BITS:
            a ^= PRIMITIVE_POLY
    return product


def gf_powers():
    powers = [1]
    for _ in range(FIELD_ORDER - 1):
        powers.append(gf_mul(powers[-1], 2))
    if len(set(powers)) != FIELD_ORDER:
        sys.exit("polynomial is not primitive")
    return powers


def minimal_poly(exponent, powers):
    # product of (x + beta) over the conjugates beta of alpha^exponent
    conjugates = []
    current = exponent % FIELD_ORDER
    while current not in conjugates:
        conjugates.append(current)
        current = (2 * current) % FIELD_ORDER
    coeffs = [1]
    for conjugate in conjugates:
        root = powers[conjugate]
        shifted = [0] + coeffs
        scaled = [gf_mul(c, root) for c in coeffs] + [0]
        coeffs = [s ^ t for s, t in zip(shifted, scaled)]
    if any(c > 1 for c in coeffs):
        sys.exit("minimal polynomial is not binary")
    return sum(c << i for i, c in enumerate(coeffs))


def poly_mul(a, b):
    product = 0
    for i in range(b.bit_length()):
        if (b >> i) & 1:
            product ^= a << i
    return product


def poly_mod(value, divisor):
    degree = divisor.bit_length() - 1
    for i in range(value.bit_length() - 1, degree - 1, -1):
        if (value >> i) & 1:
            value ^= divisor << (i - degree)
    return value


def position_exponent(bit):
    # data bits hold x^18 .. x^273, check bits x^0 .. x^17
    if bit < WORD_BITS:
        return bit + BCH_CHECK_BITS
    return bit - WORD_BITS


def hex_literal(width, value):
    return f"{width}'h{value:0{(width + 3) // 4}x}"


def array_lines(name, elem_decl, count_decl, width, values):
    lines = [f"  localparam logic {elem_decl} {name}[{count_decl}] = '{{"]
    for index, value in enumerate(values):
        sep = "," if index + 1 < len(values) else ""
        lines.append(f"      {hex_literal(width, value)}{sep}")
    lines.append("  };")
    return lines


def build_tables():
    powers = gf_powers()
    log = {value: exponent for exponent, value in enumerate(powers)}

    m1 = minimal_poly(1, powers)
    m3 = minimal_poly(3, powers)
    generator = poly_mul(m1, m3)
    if generator.bit_length() - 1 != BCH_CHECK_BITS:
        sys.exit("generator degree is not 18")

    exponents = [position_exponent(bit) for bit in range(BCH_BITS)]

    # check rows: remainder of x^(18+j) for data bit j, overall parity last
    columns = [poly_mod(1 << exponents[j], generator) for j in range(WORD_BITS)]
    enc_rows = []
    for row in range(BCH_CHECK_BITS):
        enc_rows.append(sum(((columns[j] >> row) & 1) << j for j in range(WORD_BITS)))
    parity_row = 0
    for j in range(WORD_BITS):
        weight = 1 + bin(columns[j]).count("1")
        parity_row |= (weight & 1) << j
    enc_rows.append(parity_row)

    s1_rows = []
    s3_rows = []
    for row in range(FIELD_BITS):
        s1_rows.append(sum(((powers[e] >> row) & 1) << b for b, e in enumerate(exponents)))
        s3_rows.append(
            sum(((powers[(3 * e) % FIELD_ORDER] >> row) & 1) << b for b, e in enumerate(exponents)))

    inverse = [0] + [powers[(FIELD_ORDER - log[v]) % FIELD_ORDER] for v in range(1, FIELD_ORDER + 1)]

    # roots of x^2 + sigma1 x + sigma2 are sigma1 y with y^2 + y = sigma2 / sigma1^2, which has a
    # solution exactly when the trace of the right side is zero
    trace = []
    for bit in range(FIELD_BITS):
        value = 1 << bit
        total = 0
        for _ in range(FIELD_BITS):
            total ^= value
            value = gf_mul(value, value)
        if total not in (0, 1):
            sys.exit("trace is not binary")
        trace.append(total)
    trace_mask = sum(t << bit for bit, t in enumerate(trace))
    odd = next(v for v in range(1, FIELD_ORDER + 1)
               if bin(v & trace_mask).count("1") & 1)
    solutions = {}
    for y in range(FIELD_ORDER + 1):
        solutions.setdefault(gf_mul(y, y) ^ y, y)
    solve_cols = []
    for bit in range(FIELD_BITS):
        target = (1 << bit) ^ (odd if trace[bit] else 0)
        solve_cols.append(solutions[target])
    solve_rows = []
    for row in range(FIELD_BITS):
        solve_rows.append(sum(((solve_cols[col] >> row) & 1) << col for col in range(FIELD_BITS)))
    for value in range(FIELD_ORDER + 1):
        if bin(value & trace_mask).count("1") & 1:
            continue
        y = 0
        for col in range(FIELD_BITS):
            if (value >> col) & 1:
                y ^= solve_cols[col]
        if gf_mul(y, y) ^ y != value:
            sys.exit("quadratic solution table is wrong")

    position_root = [powers[e] for e in exponents]

    return {
        "enc_rows": enc_rows,
        "s1_rows": s1_rows,
        "s3_rows": s3_rows,
        "inverse": inverse,
        "trace_mask": trace_mask,
        "solve_rows": solve_rows,
        "position_root": position_root,
    }


def render(tables):
    out = [
        "// generated by scripts/gen_ecc_tables.py for x^9 + x^4 + 1, do not edit",
        "package dorl_ecc_tbl_pkg;",
        "",
        "  localparam int unsigned GfBits = 9;",
        "  localparam int unsigned BchBits = dorl_pkg::WordBits + dorl_pkg::BchCheckBits;",
        f"  localparam logic [GfBits:0] GfPoly = {hex_literal(10, PRIMITIVE_POLY)};",
        "",
        "  // check bit rows over the data word, overall parity last",
    ]
    out += array_lines("EncRows", "[dorl_pkg::WordBits-1:0]", "dorl_pkg::CheckBits", WORD_BITS,
                       tables["enc_rows"])
    out += ["", "  // syndrome rows over code bits [273:0]"]
    out += array_lines("SynS1Rows", "[BchBits-1:0]", "GfBits", BCH_BITS, tables["s1_rows"])
    out += [""]
    out += array_lines("SynS3Rows", "[BchBits-1:0]", "GfBits", BCH_BITS, tables["s3_rows"])
    out += ["", "  // field inverse, zero maps to zero"]
    out += array_lines("GfInverse", "[GfBits-1:0]", "2 ** GfBits", FIELD_BITS, tables["inverse"])
    out += ["", "  // for a value c of zero trace, bit k of a solution y of y^2 + y = c is ^(c & SolveRows[k])"]
    out += [f"  localparam logic [GfBits-1:0] TraceMask = {hex_literal(FIELD_BITS, tables['trace_mask'])};",
            ""]
    out += array_lines("SolveRows", "[GfBits-1:0]", "GfBits", FIELD_BITS, tables["solve_rows"])
    out += ["", "  // alpha^e of each position, the locator root that flips it"]
    out += array_lines("PositionRoot", "[GfBits-1:0]", "BchBits", FIELD_BITS,
                       tables["position_root"])
    out += ["", "endpackage", ""]
    return "\n".join(out)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    root = Path(__file__).resolve().parent.parent
    parser.add_argument("--out", type=Path, default=root / "rtl" / "ecc" / "dorl_ecc_tbl_pkg.sv")
    args = parser.parse_args()
    args.out.write_text(render(build_tables()))


if __name__ == "__main__":
    main()
