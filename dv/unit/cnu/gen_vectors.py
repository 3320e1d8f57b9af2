#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : check-node unit vectors from the reference model
# =============================================================================

import argparse
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", ".."))

from model.channel import make_frame  # noqa: E402
from model.checknode import Stats, check_node  # noqa: E402
from model.code import Code  # noqa: E402
from model.decoder import decode  # noqa: E402
from model.ratematch import recover  # noqa: E402

CODE = os.path.join(HERE, "..", "..", "tests", "cases", "codes", "gf4_z16_mb2.txt")

Q = 4
COLS = 32
COL_W = 5
C2V_W = 6
ROW_W = 35
IN_W = 40 + COLS * 32 + COLS * 24
OUT_W = 1200


def random_app(rng, mode):
    z = rng.randrange(Q)
    if mode == "tie":
        deltas = [rng.choice([0, 1, 2, 5]) for _ in range(3)]
    elif mode == "sat":
        deltas = [rng.choice([200, 250, 254, 255, 255]) for _ in range(3)]
    elif mode == "flat":
        deltas = [0, 0, 0]
    else:
        deltas = [rng.randrange(256) if rng.random() < 0.3 else rng.randrange(48)
                  for _ in range(3)]
    return z, deltas


def random_c2v(rng, mode):
    if mode == "zero":
        return [0] * Q
    if mode == "random":
        return [rng.randrange(64) for _ in range(Q)]
    vec = [rng.choice([0, rng.randrange(64), 63]) for _ in range(Q)]
    vec[rng.randrange(Q)] = 0
    return vec


def make_vector(rng):
    dc = rng.choice([2, 2, 3, 4, 5, 6, 8, 12, 20, 26, 32, rng.randrange(2, 33)])
    columns = sorted(rng.sample(range(COLS), dc))
    nc = rng.choice([1, 2])
    offset = rng.choice([0, 1, 1, 2, 3, 5, 63, rng.randrange(64)])
    app_mode = rng.choice(["tie", "sat", "flat", "mix", "mix", "mix"])
    c2v_mode = rng.choice(["zero", "record", "record", "random"])
    app = {}
    c2v = {}
    for p in range(COLS):
        if p in columns:
            app[p] = random_app(rng, rng.choice([app_mode, app_mode, "mix"]))
            c2v[p] = random_c2v(rng, c2v_mode)
        else:
            app[p] = (rng.randrange(256), [rng.randrange(256) for _ in range(3)])
            c2v[p] = [rng.randrange(64) for _ in range(Q)]
    return columns, nc, offset, app, c2v


def cost_vector(z, deltas):
    u = [0] * Q
    for e in range(1, Q):
        u[z ^ e] = deltas[e - 1]
    return u


def pack_inputs(columns, nc, offset, app, c2v):
    col_en = sum(1 << p for p in columns)
    ctl = 1 << 39 | col_en << 7 | (nc == 2) << 6 | offset
    app_word = 0
    c2v_word = 0
    for p in range(COLS):
        z, deltas = app[p]
        app_word |= (z | deltas[0] << 8 | deltas[1] << 16 | deltas[2] << 24) << (32 * p)
        c2v_word |= sum(c << (C2V_W * a) for a, c in enumerate(c2v[p])) << (24 * p)
    return ctl << (IN_W - 40) | app_word << (COLS * 24) | c2v_word


def pack_row(row):
    devs = [col for col, _ in row.devs]
    dev0 = (1 << COL_W | devs[0]) if devs else 0
    dev1 = (1 << COL_W | devs[1]) if len(devs) > 1 else 0
    return (row.w << 29 | dev1 << 23 | dev0 << 17 | row.m1 << 11 | row.m2 << 5 | row.idx1)


def pack_expected(columns, result):
    rec = result.record
    zp = sum(rec.zp[p] << (2 * p) for p in columns)
    rows = sum(pack_row(rec.rows[e - 1]) << (ROW_W * (e - 1)) for e in range(1, Q))
    rec_word = zp << (2 + 3 * ROW_W) | rec.beta << (3 * ROW_W) | rows
    app_word = 0
    for p, (z, u) in zip(columns, result.app):
        deltas = [u[z ^ e] for e in range(1, Q)]
        app_word |= (z | deltas[0] << 8 | deltas[1] << 16 | deltas[2] << 24) << (32 * p)
    rec_bits = 64 + 2 + 3 * ROW_W
    return (int(result.sat) << (1 + rec_bits + 1024) | int(result.changed) << (rec_bits + 1024)
            | rec_word << 1024 | app_word)


def decode_checks(rng, count):
    """Check inputs seen while decoding noisy words of a small code."""
    import numpy as np
    code = Code.load(CODE)
    nrng = np.random.default_rng(rng.randrange(1 << 30))
    found = []
    while len(found) < count:
        info = [rng.randrange(4) for _ in range(code.km)]
        frame = make_frame(code, code.encode(info), code.n, 0, 0, 0, rng.choice([3.0, 5.0, 7.0]),
                           nrng)
        nc = rng.choice([1, 2])
        offset = rng.choice([0, 1, 2, 4])

        def keep(columns, perm, old, nc, offset, result):
            app = {}
            c2v = {}
            for p in range(COLS):
                app[p] = (rng.randrange(256), [rng.randrange(256) for _ in range(3)])
                c2v[p] = [rng.randrange(64) for _ in range(Q)]
            for p, (z, u), vec in zip(columns, perm, old):
                app[p] = (z, [u[z ^ e] for e in range(1, Q)])
                c2v[p] = vec
            found.append((columns, nc, offset, app, c2v))

        decode(code, recover(code, frame, 0, 0, 0), nc, 6, True, offset, trace=keep)
    return found[:count]


def main():
    parser = argparse.ArgumentParser(description="write check-node unit vectors")
    parser.add_argument("--out", required=True)
    parser.add_argument("--count", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=4)
    parser.add_argument("--decoded", type=int, default=500,
                        help="vectors taken from decodes of a small code")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)
    stats = Stats()
    nc2_count = 0
    sat_count = 0
    changed_count = 0
    with open(os.path.join(args.out, "cnu_in.hex"), "w") as fin, \
            open(os.path.join(args.out, "cnu_exp.hex"), "w") as fexp:
        decoded = decode_checks(rng, min(args.decoded, args.count))
        for index in range(args.count):
            if index < len(decoded):
                columns, nc, offset, app, c2v = decoded[index]
            else:
                columns, nc, offset, app, c2v = make_vector(rng)
            perm = [(app[p][0], cost_vector(*app[p])) for p in columns]
            result = check_node(Q, columns, perm, [c2v[p] for p in columns], nc, offset)
            stats.add(result.stats)
            nc2_count += nc == 2
            sat_count += result.sat
            changed_count += result.changed
            fin.write(f"{pack_inputs(columns, nc, offset, app, c2v):0{IN_W // 4}x}\n")
            fexp.write(f"{pack_expected(columns, result):0{OUT_W // 4}x}\n")
    with open(os.path.join(args.out, "cnu_count.hex"), "w") as handle:
        handle.write(f"{args.count:08x}\n")
    print(f"{args.count} vectors: nc 2 in {nc2_count}, satisfied {sat_count}, changed "
          f"{changed_count}, equation (11) and select agree on {stats.select_agree} checks, "
          f"single deviation on entry zero {stats.single_on_zero}, output from m2 "
          f"{stats.fill_m2}, shared output states {stats.shared_state}, pair wins "
          f"{stats.pair_wins}, V2C saturated {stats.sat_v2c}, m1 = m2 ties {stats.ties_idx1}")
    # Two configurations never fill one output state at q = 4, so that count stays 0
    for name in ("single_on_zero", "fill_m2", "pair_wins", "sat_v2c", "ties_idx1"):
        if getattr(stats, name) == 0:
            sys.exit(f"corner case {name} not reached")


if __name__ == "__main__":
    main()
