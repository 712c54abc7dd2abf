#!/usr/bin/env python3
"""Generate the MRAM line BCH tables package and the BCH test vectors with galois.

The code is the narrow-sense double-error-correcting binary BCH code of length 1023
over GF(2^10) with primitive polynomial x^10 + x^3 + 1, shortened to 512 data bits.
Codeword bit p is the coefficient of x^p: positions 0-19 are the check bits and
positions 20-531 are data bits 0-511. Check bit 20 is the even parity over all 512
data bits and the 20 BCH check bits.

Usage: python3 scripts/gen_bch.py [--seed N] [--rtl FILE] [--vectors DIR]
"""

import argparse
import pathlib
import random

import galois

GF_M = 10
GF_ORDER = (1 << GF_M) - 1
PRIMITIVE_POLY = "x^10 + x^3 + 1"
DATA_W = 512
PARITY_W = 20
CODE_W = DATA_W + PARITY_W
CHECK_W = PARITY_W + 1
ROW_W = DATA_W + CHECK_W

GF = galois.GF(2**GF_M, irreducible_poly=PRIMITIVE_POLY)
BCH = galois.BCH(GF_ORDER, GF_ORDER - PARITY_W, extension_field=GF)
ALPHA = GF.primitive_element


# CODE IN BIT VECTORS
def encode(data):
    """Return the 21 check bits of a 512-bit data integer, computed by galois."""
    message = galois.GF2([(data >> (DATA_W - 1 - i)) & 1 for i in range(DATA_W)])
    codeword = BCH.encode(message)
    check = 0
    for p in range(PARITY_W):
        if int(codeword[CODE_W - 1 - p]):
            check |= 1 << p
    parity = (bin(data).count("1") + bin(check).count("1")) & 1
    return check | (parity << PARITY_W)


def split_row(row):
    """A 533-bit row is {check[20], data[511:0], check[19:0]} in code order."""
    check = row & ((1 << PARITY_W) - 1)
    data = (row >> PARITY_W) & ((1 << DATA_W) - 1)
    check |= ((row >> CODE_W) & 1) << PARITY_W
    return data, check


def join_row(data, check):
    low = check & ((1 << PARITY_W) - 1)
    return low | (data << PARITY_W) | (((check >> PARITY_W) & 1) << CODE_W)


def galois_decode(row):
    """Decode the 532 code bits with galois; returns (corrected row, errors) or None."""
    bits = galois.GF2([(row >> (CODE_W - 1 - i)) & 1 for i in range(CODE_W)])
    message, errors = BCH.decode(bits, output="codeword", errors=True)
    if errors < 0:
        return None
    fixed = 0
    for i in range(CODE_W):
        if int(message[i]):
            fixed |= 1 << (CODE_W - 1 - i)
    return fixed | (row & (1 << CODE_W)), int(errors)


# TABLES
def log_table():
    table = [0] * (GF_ORDER + 1)
    for k in range(GF_ORDER):
        table[int(ALPHA**k)] = k
    return table


def quadratic_entry(c, roots_of, log):
    """Roots of y^2 + y = c as (solvable, log y0, log y1)."""
    if c == 0 or c not in roots_of:
        return 0, 0, 0
    y0 = roots_of[c]
    return 1, log[y0], log[y0 ^ 1]


def build_tables():
    log = log_table()
    cube = [(3 * log[x]) % GF_ORDER if x else 0 for x in range(GF_ORDER + 1)]

    roots_of = {}
    for y in range(GF_ORDER + 1):
        value = int(GF(y) ** 2 + GF(y))
        if y < (y ^ 1):
            roots_of[value] = y

    # index k stands for c = alpha^k + 1; k = 1023 never occurs
    quad = []
    for k in range(GF_ORDER + 1):
        c = int(ALPHA**k + GF(1)) if k < GF_ORDER else 0
        quad.append(quadratic_entry(c, roots_of, log))
    quad_one = quadratic_entry(1, roots_of, log)

    syn1 = [0] * GF_M
    syn3 = [0] * GF_M
    for p in range(CODE_W):
        x1 = int(ALPHA**p)
        x3 = int(ALPHA ** (3 * p))
        for b in range(GF_M):
            if (x1 >> b) & 1:
                syn1[b] |= 1 << p
            if (x3 >> b) & 1:
                syn3[b] |= 1 << p

    encoder = [0] * CHECK_W
    for i in range(DATA_W):
        check = encode(1 << i)
        for j in range(CHECK_W):
            if (check >> j) & 1:
                encoder[j] |= 1 << i
    return log, cube, quad, quad_one, syn1, syn3, encoder


def self_check(log, cube, quad, quad_one, syn1, syn3, encoder):
    """The tables against galois on their own, before anything is written."""
    rng = random.Random(1)
    for _ in range(50):
        data = rng.getrandbits(DATA_W)
        check = 0
        for j in range(CHECK_W):
            check |= (bin(data & encoder[j]).count("1") & 1) << j
        assert check == encode(data)
    for k in range(GF_ORDER):
        solvable, log_y0, log_y1 = quad[k]
        if solvable:
            y0, y1 = ALPHA**log_y0, ALPHA**log_y1
            c = ALPHA**k + GF(1)
            assert y0 * y0 + y0 == c and y1 * y1 + y1 == c
    assert quad_one[0] == 1
    assert BCH.d == 5 and BCH.generator_poly.degree == PARITY_W
    for x in range(1, GF_ORDER + 1):
        assert ALPHA ** log[x] == GF(x) and ALPHA ** cube[x] == GF(x) ** 3
    for p in (0, 1, 19, 20, 300, CODE_W - 1):
        s1 = sum(((syn1[b] >> p) & 1) << b for b in range(GF_M))
        s3 = sum(((syn3[b] >> p) & 1) << b for b in range(GF_M))
        assert s1 == int(ALPHA**p) and s3 == int(ALPHA ** (3 * p))


# SYSTEMVERILOG PACKAGE
def sv_array(name, width, values):
    digits = (width + 3) // 4
    lines = [f"  localparam logic [{width - 1}:0] {name}[{len(values)}] = '{{"]
    for index, value in enumerate(values):
        tail = "," if index + 1 < len(values) else ""
        lines.append(f"      {width}'h{value:0{digits}x}{tail}")
    lines.append("  };")
    return "\n".join(lines)


def sv_table(name, width, values):
    """A lookup table stored one output bit per vector, highest bit first. Each bit is
    read as its own 1024-to-1 select, so synthesis builds logic from it and never
    infers one wide ROM."""
    digits = len(values) // 4
    lines = [f"  localparam logic [{width - 1}:0][{len(values) - 1}:0] {name} = {{"]
    for bit in reversed(range(width)):
        vector = 0
        for index, value in enumerate(values):
            vector |= ((value >> bit) & 1) << index
        tail = "," if bit else ""
        lines.append(f"    {len(values)}'h{vector:0{digits}x}{tail}")
    lines.append("  };")
    return "\n".join(lines)


def write_package(path, log, cube, quad, quad_one, syn1, syn3, encoder):
    quad_words = [(s << (2 * GF_M)) | (y1 << GF_M) | y0 for s, y0, y1 in quad]
    s, y0, y1 = quad_one
    quad_one_word = (s << (2 * GF_M)) | (y1 << GF_M) | y0
    text = [
        "// Generated by scripts/gen_bch.py with galois. Do not edit.",
        "package bt_ecc_bch_tables_pkg;",
        "",
        "  // Each codec reads only its own tables, so the rest are unused in its lint.",
        "  /* verilator lint_off UNUSEDPARAM */",
        "",
        "  // CODE",
        f"  localparam int GF_M = {GF_M};",
        f"  localparam int GF_ORDER = {GF_ORDER};  // x^10 + x^3 + 1",
        f"  localparam int BCH_DATA_W = {DATA_W};",
        f"  localparam int BCH_PARITY_W = {PARITY_W};",
        f"  localparam int BCH_CODE_W = {CODE_W};",
        f"  localparam int BCH_CHECK_W = {CHECK_W};",
        f"  localparam int QUAD_W = {2 * GF_M + 1};  // {{solvable, log y1, log y0}}",
        "",
        "  // ENCODER, data bits in each check bit",
        sv_array("ENCODE_MASK", DATA_W, encoder),
        "",
        "  // SYNDROMES, code positions in each bit of S1 and S3",
        sv_array("SYNDROME1_MASK", CODE_W, syn1),
        "",
        sv_array("SYNDROME3_MASK", CODE_W, syn3),
        "",
        "  // LOGARITHMS, entry 0 unused",
        sv_table("GF_LOG", GF_M, log),
        "",
        sv_table("GF_LOG_CUBE", GF_M, cube),
        "",
        "  // ROOTS OF y^2 + y = alpha^k + 1, indexed by k",
        sv_table("QUAD_ROOTS", 2 * GF_M + 1, quad_words),
        "",
        "  // roots for c = 1, taken when S3 is zero",
        f"  localparam logic [{2 * GF_M}:0] QUAD_ROOTS_ONE = {2 * GF_M + 1}'h{quad_one_word:06x};",
        "",
        "  /* verilator lint_on UNUSEDPARAM */",
        "",
        "endpackage",
        "",
    ]
    path.write_text("\n".join(text))


# TEST VECTORS
def flip(row, positions):
    for p in positions:
        row ^= 1 << p
    return row


def expected_result(received):
    """Bounded-distance decoding of a row: galois on the 532 code bits, then the overall
    parity decides between an error in the parity bit and a third error."""
    parity = bin(received).count("1") & 1
    decoded = galois_decode(received & ((1 << CODE_W) - 1))
    if decoded is not None:
        fixed, errors = decoded
        if errors == 0:
            return fixed, parity, parity
        if errors == 1:
            return fixed, 1, 1 if parity else 2
        if errors == 2 and not parity:
            return fixed, 1, 2
    return received, 2, 0


def make_vector(data, positions):
    """One line: received data and check, golden data and check, expected output."""
    check = encode(data)
    golden = join_row(data, check)
    received = flip(golden, positions)
    count = len(positions)
    fixed, status, errors = expected_result(received)
    if count <= 2:
        assert fixed & ((1 << CODE_W) - 1) == golden & ((1 << CODE_W) - 1)
        assert status == (1 if count else 0) and errors == count
    if count == 3:
        assert status == 2
    expected_data = split_row(fixed)[0]
    rx_data, rx_check = split_row(received)
    return (f"{count:x} {rx_data:0128x} {rx_check:06x} {data:0128x} {check:06x} "
            f"{expected_data:0128x} {status:x} {errors:x}")


def edge_patterns(rng, double_count, single_count):
    """Error patterns whose decoder locators include position 532, the first one past
    the shortened code: four errors that look like two, one of them at 532, and four
    errors plus the parity bit that look like one error at 532."""
    log = log_table()
    power = [int(ALPHA**k) for k in range(GF_ORDER)]
    doubles = []
    singles = []
    while len(doubles) < double_count or len(singles) < single_count:
        errors = rng.sample(range(CODE_W), 3)
        s1 = 0
        s3 = 0
        for e in errors + [CODE_W]:
            s1 ^= power[e % GF_ORDER]
            s3 ^= power[3 * e % GF_ORDER]
        if s1 == 0:
            continue
        if s3 == power[3 * log[s1] % GF_ORDER]:
            x = log[s1]
            if x < CODE_W and x not in errors and len(singles) < single_count:
                singles.append(errors + [x, CODE_W])
            continue
        if len(doubles) >= double_count:
            continue
        word = galois.GF2.Zeros(GF_ORDER)
        for e in errors + [CODE_W]:
            word[GF_ORDER - 1 - e] ^= 1
        fixed, count = BCH.decode(word, output="codeword", errors=True)
        if count != 2:
            continue
        flips = [GF_ORDER - 1 - i for i in range(GF_ORDER) if fixed[i] != word[i]]
        if all(f < CODE_W and f not in errors for f in flips):
            doubles.append(errors + [flips[0]])
    return doubles + singles


def write_vectors(directory, seed):
    rng = random.Random(seed)
    ones = (1 << DATA_W) - 1
    check_positions = list(range(PARITY_W)) + [CODE_W]
    data_positions = list(range(PARITY_W, CODE_W))
    every = list(range(ROW_W))
    lines = []

    # fixed words
    for data in (0, ones):
        lines.append(make_vector(data, []))
        for p in (0, PARITY_W - 1, PARITY_W, CODE_W - 1, CODE_W):
            lines.append(make_vector(data, [p]))
        lines.append(make_vector(data, [0, CODE_W]))
        lines.append(make_vector(data, [PARITY_W, CODE_W - 1]))
        lines.append(make_vector(data, [CODE_W - 1, CODE_W]))
        lines.append(make_vector(data, [0, PARITY_W, CODE_W]))
        for count in (1, 2, 3):
            for _ in range(4):
                lines.append(make_vector(data, rng.sample(every, count)))

    # random words
    for _ in range(40):
        lines.append(make_vector(rng.getrandbits(DATA_W), []))
    for _ in range(60):
        lines.append(make_vector(rng.getrandbits(DATA_W), rng.sample(every, 1)))
    for _ in range(20):
        lines.append(make_vector(rng.getrandbits(DATA_W), rng.sample(check_positions, 1)))
    for _ in range(100):
        lines.append(make_vector(rng.getrandbits(DATA_W), rng.sample(every, 2)))
    for _ in range(20):
        pair = [rng.choice(data_positions), rng.choice(check_positions)]
        lines.append(make_vector(rng.getrandbits(DATA_W), pair))
    for _ in range(20):
        lines.append(make_vector(rng.getrandbits(DATA_W), rng.sample(check_positions, 2)))
    for _ in range(20):
        lines.append(make_vector(rng.getrandbits(DATA_W), [rng.choice(data_positions), CODE_W]))
    for _ in range(80):
        lines.append(make_vector(rng.getrandbits(DATA_W), rng.sample(every, 3)))
    for _ in range(20):
        triple = rng.sample(data_positions, 2) + [CODE_W]
        lines.append(make_vector(rng.getrandbits(DATA_W), triple))
    for _ in range(10):
        lines.append(make_vector(rng.getrandbits(DATA_W), rng.sample(check_positions, 3)))

    # beyond the design distance, where the outcome is whatever bounded-distance
    # decoding gives, miscorrection included
    for count, number in ((4, 80), (5, 40)):
        for _ in range(number):
            lines.append(make_vector(rng.getrandbits(DATA_W), rng.sample(every, count)))

    for positions in edge_patterns(rng, 8, 4):
        lines.append(make_vector(rng.getrandbits(DATA_W), positions))

    directory.mkdir(parents=True, exist_ok=True)
    (directory / "bch_vectors.hex").write_text("\n".join(lines) + "\n")
    return len(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=2024)
    parser.add_argument("--rtl", default="rtl/ecc/bt_ecc_bch_tables_pkg.sv")
    parser.add_argument("--vectors", default="dv/tests/cases/bch")
    args = parser.parse_args()

    tables = build_tables()
    self_check(*tables)
    write_package(pathlib.Path(args.rtl), *tables)
    count = write_vectors(pathlib.Path(args.vectors), args.seed)
    print(f"wrote {args.rtl} and {count} vectors in {args.vectors}")


if __name__ == "__main__":
    main()
