#!/usr/bin/env python3
# =============================================================================
# gen_codes.py : team code tables with girth and cycle checks
# =============================================================================

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", ".."))

from model.construct import build_staircase, four_cycles, six_cycles, bad_cycles  # noqa: E402

# name               q   Z    nb  mb  seed
CODES = [
    ("gf4_n3888",    4,  144, 27, 3,  3888),
    ("gf32_n928",    32, 32,  29, 4,  928),
    ("gf4_z8_mb1",   4,  8,   4,  1,  8),
    ("gf4_z16_mb2",  4,  16,  6,  2,  16),
    ("gf32_n1024",   32, 32,  32, 2,  1024),
]


def main():
    parser = argparse.ArgumentParser(description="write the team code tables")
    parser.add_argument("--out", default=os.path.join(HERE, "codes"))
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for name, q, z, nb, mb, seed in CODES:
        code, info = build_staircase(q, z, nb, mb, seed)
        problems = [code.refusal(), four_cycles(code), bad_cycles(code, six_cycles(code))]
        if problems[0] is not None or problems[1] or problems[2] or not code.is_staircase():
            sys.exit(f"{name}: construction failed {problems}")
        path = os.path.join(args.out, name + ".txt")
        with open(path, "w") as handle:
            handle.write(code.dumps("dv/tests/cases/gen_codes.py"))
        degrees = " ".join(str(len(code.row_blocks(row))) for row in range(mb))
        print(f"{name}: q {q} Z {z} nb {nb} mb {mb} N {code.n} Km {code.km} "
              f"row degrees {degrees}, lifted 6-cycles {info['six_cycles']} block cycles "
              f"(product one in none), no lifted 4-cycle")


if __name__ == "__main__":
    main()
