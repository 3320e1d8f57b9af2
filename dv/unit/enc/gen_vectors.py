#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : encoder unit cases from the reference model
# =============================================================================

import argparse
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", ".."))

from model.code import Code, LIMITS  # noqa: E402

CODES = os.path.join(HERE, "..", "..", "tests", "cases", "codes")

IN_BITS = 512
OUT_BITS = 256

# Case kinds
ENCODE = 0
EARLY_LAST = 1
LATE_LAST = 2
REFUSED_ENCODE = 3
ROWS_ONLY = 4

# Output backpressure: none, random, heavy
READY_ALWAYS = 0
READY_RANDOM = 1
READY_RARE = 2


def pack(symbols, width, beat_bits, rng=None):
    """Pack symbols LSB first; padding is random when rng is given."""
    value = 0
    for i, sym in enumerate(symbols):
        value |= sym << (width * i)
    total = width * len(symbols)
    beats = max(1, -(-total // beat_bits))
    if rng is not None and total % beat_bits:
        pad = rng.getrandbits(beats * beat_bits - total)
        value |= pad << total
    mask = (1 << beat_bits) - 1
    return [(value >> (beat_bits * b)) & mask for b in range(beats)]


def random_staircase(rng, q, z, nb, mb, density):
    code = Code(q, z, nb, mb)
    first = nb - mb
    for row in range(mb):
        cols = [col for col in range(first) if rng.random() < density]
        if not cols:
            cols = [rng.randrange(first)]
        for col in cols:
            code.blocks[(row, col)] = (rng.randrange(z), rng.randrange(1, q))
        code.blocks[(row, first + row)] = (rng.randrange(z), rng.randrange(1, q))
        if row > 0:
            code.blocks[(row, first + row - 1)] = (rng.randrange(z), rng.randrange(1, q))
    return code


def random_geometry(rng, q):
    lim = LIMITS[q]
    while True:
        z = 8 * rng.randint(1, lim["z_max"] // 8)
        nb = rng.randint(2, 32)
        mb = rng.randint(1, min(6, nb - 1))
        if nb * z <= lim["n_max"]:
            return z, nb, mb


def break_staircase(rng, code):
    """Add or remove one parity block; the code stays valid, mb is at least 2."""
    first = code.nb - code.mb
    choice = rng.randrange(3)
    if choice == 0:
        # the last parity column gets a block above its own row
        row = rng.randrange(code.mb - 1)
        code.blocks[(row, code.nb - 1)] = (rng.randrange(code.z), rng.randrange(1, code.q))
    elif choice == 1:
        # the lower block of a parity column goes missing
        col = first + rng.randrange(code.mb - 1)
        code.blocks.pop((col - first + 1, col))
        code.blocks[(col - first + 1, 0)] = (rng.randrange(code.z), rng.randrange(1, code.q))
    else:
        # row 0 meets a second parity column
        col = first + rng.randrange(1, code.mb)
        code.blocks[(0, col)] = (rng.randrange(code.z), rng.randrange(1, code.q))


def make_case(rng, code, kind, ready, s=None):
    km = code.km
    if s is None:
        s = rng.randrange(0, km) if rng.random() < 0.5 else 0
    k = km - s
    width = {4: 2, 32: 5}[code.q]
    info = [rng.randrange(code.q) for _ in range(k)]
    lines = []
    enc = code.is_staircase()
    if kind not in (REFUSED_ENCODE, ROWS_ONLY) and not enc:
        raise ValueError("case needs an encodable code")
    in_beats = pack(info, width, IN_BITS, rng) if kind != ROWS_ONLY else []
    out_beats = []
    if kind == ENCODE:
        word = code.encode(info + [0] * s)
        if not code.galois_check(word) or not code.syndrome_ok(word):
            raise RuntimeError("model codeword fails H")
        if word[:k] != info:
            raise RuntimeError("model codeword is not systematic")
        sent = word[:k] + word[km:]
        out_beats = pack(sent, width, OUT_BITS)
    blocks = sorted((key, value) for key, value in code.blocks.items()
                    if key[0] < code.mb and key[1] < code.nb)
    lines.append(f"C {code.q} {code.z} {code.nb} {code.mb} {s} {int(enc)} {kind} {ready} "
                 f"{len(blocks)} {len(in_beats)} {len(out_beats)}")
    for (row, col), (shift, coef) in blocks:
        lines.append(f"B {row} {col} {shift} {coef}")
    for beat in in_beats:
        lines.append(f"I {beat:0128x}")
    for beat in out_beats:
        lines.append(f"O {beat:064x}")
    return lines


def main():
    parser = argparse.ArgumentParser(description="write encoder unit cases")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=40)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    cases = []

    # Team codes, unshortened and at their own shortening, measured without backpressure
    team4 = Code.load(os.path.join(CODES, "gf4_n3888.txt"))
    team32 = Code.load(os.path.join(CODES, "gf32_n928.txt"))
    cases.append(make_case(rng, team4, ENCODE, READY_ALWAYS, s=0))
    cases.append(make_case(rng, team32, ENCODE, READY_ALWAYS, s=91))
    cases.append(make_case(rng, team4, ENCODE, READY_RANDOM))
    cases.append(make_case(rng, team32, ENCODE, READY_RARE))
    for name in ("gf4_z8_mb1.txt", "gf4_z16_mb2.txt"):
        code = Code.load(os.path.join(CODES, name))
        cases.append(make_case(rng, code, ENCODE, READY_RANDOM))

    # Random staircase codes at both fields, some blocks absent
    for index in range(args.count):
        q = 4 if index % 2 == 0 else 32
        z, nb, mb = random_geometry(rng, q)
        code = random_staircase(rng, q, z, nb, mb, rng.choice([1.0, 0.6, 0.3]))
        assert code.refusal() is None, code.refusal()
        kind = ENCODE
        if index % 9 == 4:
            kind = EARLY_LAST
        elif index % 9 == 7:
            kind = LATE_LAST
        cases.append(make_case(rng, code, kind, rng.randrange(3)))

    # Valid codes that are not encodable
    for index in range(6):
        q = 4 if index % 2 == 0 else 32
        while True:
            z, nb, mb = random_geometry(rng, q)
            if mb >= 2:
                break
        code = random_staircase(rng, q, z, nb, mb, 0.7)
        break_staircase(rng, code)
        if code.refusal() is None and not code.is_staircase():
            cases.append(make_case(rng, code, REFUSED_ENCODE, READY_ALWAYS))

    # Decode row loads of three, four and six rows, then the team encode jobs they meet
    loads = [
        make_case(rng, team4, ROWS_ONLY, READY_ALWAYS, s=0),
        make_case(rng, team32, ROWS_ONLY, READY_ALWAYS, s=0),
        make_case(rng, random_staircase(rng, 32, 32, 32, 6, 0.6), ROWS_ONLY, READY_ALWAYS, s=0),
        make_case(rng, team4, ENCODE, READY_ALWAYS, s=0),
        make_case(rng, team32, ENCODE, READY_ALWAYS, s=91),
    ]

    os.makedirs(args.out, exist_ok=True)
    for name, group in (("cases.txt", cases), ("loads.txt", loads)):
        with open(os.path.join(args.out, name), "w") as handle:
            handle.write(f"{len(group)}\n")
            for lines in group:
                handle.write("\n".join(lines) + "\n")
    print(f"{len(cases)} encoder cases, {len(loads)} row load cases")


if __name__ == "__main__":
    main()
