#!/usr/bin/env python3
# =============================================================================
# gen_records.py : GF(32) check records and regenerated C2V from the model
# =============================================================================

import argparse
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", ".."))

from model.checknode import check_node, regen  # noqa: E402

Q = 32
COLS = 32
LANES = 8
GROUPS_PER_PHASE = 24
COL_W = 5
GF_W = 5
C2V_W = 6
VEC_W = Q * C2V_W


# =============================================================================
# Packing in the order of the package's c2v_rec32_t, most significant first
# =============================================================================

def pack_row(row):
    devs = row.devs + [(0, 0)] * (2 - len(row.devs))
    fields = [
        (row.w, C2V_W),
        (1 if len(row.devs) > 1 else 0, 1),
        (devs[1][0], COL_W),
        (1, 1),
        (devs[0][0], COL_W),
        (row.m1, C2V_W),
        (row.m2, C2V_W),
        (row.idx1, COL_W),
    ]
    value = 0
    for field, width in fields:
        value = (value << width) | field
    return value


def pack_record(record):
    value = 0
    for p in reversed(range(COLS)):
        value = (value << GF_W) | record.zp.get(p, 0)
    value = (value << GF_W) | record.beta
    for e in reversed(range(1, Q)):
        value = (value << 35) | pack_row(record.rows[e - 1])
    return value


def pack_vectors(vectors):
    value = 0
    for p in reversed(range(COLS)):
        for a in reversed(range(Q)):
            value = (value << C2V_W) | vectors[p][a]
    return value


# =============================================================================
# Random checks
# =============================================================================

def random_check(rng, offset):
    dc = rng.choice([2, 3, 5, 8, 9, 16, 26, 27, 32, rng.randrange(2, 33)])
    columns = sorted(rng.sample(range(COLS), dc))
    nc = rng.choice([1, 2])
    app = []
    c2v = []
    for _ in columns:
        costs = [rng.randrange(256) if rng.random() < 0.3 else rng.randrange(40)
                 for _ in range(Q)]
        low = min(costs)
        costs = [c - low for c in costs]
        app.append((costs.index(0), costs))
        if rng.random() < 0.3:
            c2v.append([0] * Q)
        else:
            c2v.append([rng.randrange(64) for _ in range(Q)])
    result = check_node(Q, columns, app, c2v, nc, offset)
    vectors = [[0] * Q for _ in range(COLS)]
    for p in columns:
        vectors[p] = regen(result.record, p, offset)
    mask = sum(1 << p for p in columns)
    return pack_record(result.record), pack_vectors(vectors), mask


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--phases", type=int, default=3)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)

    recs = []
    exps = []
    masks = []
    offsets = []
    for phase in range(args.phases):
        offset = [1, 0, 63, rng.randrange(64)][phase % 4]
        offsets.append(offset)
        for _ in range(GROUPS_PER_PHASE * LANES):
            rec, exp, mask = random_check(rng, offset)
            recs.append(rec)
            exps.append(exp)
            masks.append(mask)

    def write(name, values, width):
        digits = (width + 3) // 4
        with open(os.path.join(args.out, name), "w") as out:
            for value in values:
                out.write(f"{value:0{digits}x}\n")

    write("c2v32_rec.hex", recs, 1250)
    write("c2v32_exp.hex", exps, COLS * VEC_W)
    write("c2v32_mask.hex", masks, COLS)
    write("c2v32_offset.hex", offsets, C2V_W)
    write("c2v32_phases.hex", [args.phases], 8)


if __name__ == "__main__":
    main()
