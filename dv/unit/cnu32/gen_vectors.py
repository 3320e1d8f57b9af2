#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : GF(32) check-node unit vectors from the reference model
# =============================================================================

import argparse
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", ".."))

from model.channel import make_frame  # noqa: E402
from model.checknode import Stats, check_node, regen  # noqa: E402
from model.code import Code  # noqa: E402
from model.decoder import decode, permute, unpermute  # noqa: E402
from model.gf import field  # noqa: E402
from model.ratematch import recover  # noqa: E402

CODE = os.path.join(HERE, "..", "..", "tests", "cases", "codes", "gf32_n928.txt")

Q = 32
COLS = 32
BEATS = 4
LANES = 8
COST_W = 8
C2V_W = 6
COL_W = 5
GF_W = 5
ROW_W = 35
CTL_W = 18 + LANES * GF_W
BEAT_IN_W = CTL_W + LANES * Q * COST_W + LANES * Q * C2V_W
REC_W = COLS * GF_W + GF_W + (Q - 1) * ROW_W
EXP_W = 2 + REC_W + COLS * Q * COST_W
PERM_W = 2 * COLS * Q * COST_W
C2V_MAX_VALUE = (1 << C2V_W) - 1
GF = field(Q)

# =============================================================================
# Random inputs
# =============================================================================


def random_deltas(rng, mode):
    if mode == "tie":
        return [rng.choice([0, 1, 2, 3, 7]) for _ in range(Q - 1)]
    if mode == "sat":
        return [rng.choice([200, 250, 254, 255, 255]) for _ in range(Q - 1)]
    if mode == "allsat":
        return [255] * (Q - 1)
    if mode == "flat":
        return [0] * (Q - 1)
    if mode == "low":
        return [rng.randrange(24) for _ in range(Q - 1)]
    return [rng.randrange(256) if rng.random() < 0.3 else rng.randrange(64)
            for _ in range(Q - 1)]


def random_c2v(rng, mode):
    if mode == "zero":
        return [0] * Q
    if mode == "max":
        return [C2V_MAX_VALUE] * Q
    vec = [rng.choice([0, rng.randrange(64), 63]) for _ in range(Q)]
    vec[rng.randrange(Q)] = 0
    return vec



def junk_column(rng):
    return (rng.randrange(256), [rng.randrange(256) for _ in range(Q - 1)]), \
        [rng.randrange(64) for _ in range(Q)]


def cost_vector(z, deltas):
    u = [0] * Q
    for e in range(1, Q):
        u[z ^ e] = deltas[e - 1]
    return u


def to_deltas(z, u):
    return [u[z ^ e] for e in range(1, Q)]


def random_coefs(rng, columns):
    """h of every column slot, never zero where the column is present."""
    return {p: rng.randrange(1, Q) if p in columns else rng.randrange(Q) for p in range(COLS)}


class Check:
    """One check as the unit sees it: every column slot filled. The APP is
    kept permuted, as the model takes it, and stored through the inverse
    permutation by each column's h."""

    def __init__(self, columns, nc, offset, app, c2v, kind, coef=None, rng=None):
        self.columns = columns
        self.nc = nc
        self.offset = offset
        self.app = app
        self.c2v = c2v
        self.kind = kind
        self.coef = coef if coef is not None else random_coefs(rng, columns)

    def stored(self, p):
        """Stored symbol of column p as (z, deltas); junk slots stay raw."""
        z, deltas = self.app[p]
        if p not in self.columns:
            return z, deltas
        zs, u = unpermute(GF, self.coef[p], (z, cost_vector(z, deltas)))
        return zs, to_deltas(zs, u)

    def model(self):
        perm = [(self.app[p][0], cost_vector(*self.app[p])) for p in self.columns]
        return check_node(Q, self.columns, perm, [self.c2v[p] for p in self.columns], self.nc,
                          self.offset)


def fill_junk(rng, app, c2v):
    for p in range(COLS):
        if p not in app:
            app[p], c2v[p] = junk_column(rng)


def random_degree(rng):
    return rng.choice([2, 2, 3, 4, 5, 8, 9, 16, 26, 27, 31, 32, rng.randrange(2, 33)])


def first_visit(rng, app_mode=None, c2v_mode="zero", columns=None):
    if columns is None:
        columns = sorted(rng.sample(range(COLS), random_degree(rng)))
    nc = rng.choice([1, 2])
    offset = rng.choice([0, 1, 1, 2, 3, 5, 63, rng.randrange(64)])
    mode = app_mode or rng.choice(["tie", "sat", "flat", "low", "mix", "mix", "mix"])
    app = {}
    c2v = {}
    for p in columns:
        cmode = mode if app_mode else rng.choice([mode, mode, "mix"])
        app[p] = (rng.randrange(Q), random_deltas(rng, cmode))
        c2v[p] = random_c2v(rng, c2v_mode)
    fill_junk(rng, app, c2v)
    return Check(columns, nc, offset, app, c2v, "first" if c2v_mode == "zero" else c2v_mode,
                 rng=rng)


def later_visit(rng):
    """A second visit: the old C2V is regenerated from the first visit's record
    and the APP is the first visit's result, moved a little by other checks."""
    first = first_visit(rng)
    result = first.model()
    app = {}
    c2v = {}
    for p, (z, u) in zip(first.columns, result.app):
        deltas = to_deltas(z, u)
        for e in range(Q - 1):
            if rng.random() < 0.2:
                deltas[e] = max(0, min(255, deltas[e] + rng.randrange(-20, 21)))
        app[p] = (z, deltas)
        c2v[p] = regen(result.record, p, first.offset)
    fill_junk(rng, app, c2v)
    return Check(first.columns, first.nc, first.offset, app, c2v, "later", rng=rng)


# =============================================================================
# Directed cases
# =============================================================================


def directed(rng):
    checks = []
    full = list(range(COLS))

    # Every input saturated, first visit and later visit with full old C2V
    for cols in (full, [0, 31], sorted(rng.sample(range(COLS), 13))):
        for c2v_mode in ("zero", "max"):
            check = first_visit(rng, "allsat", c2v_mode, cols)
            for nc in (1, 2):
                checks.append(Check(check.columns, nc, check.offset, check.app, check.c2v,
                                    "saturated", check.coef))

    # A single deviation at idx1 gives entry zero; its row output is m2.
    # One small delta per row in one column, the rest large.
    for nc in (1, 2):
        cols = sorted(rng.sample(range(COLS), 6))
        app = {}
        c2v = {}
        for i, p in enumerate(cols):
            deltas = [40 + rng.randrange(20) for _ in range(Q - 1)]
            if i == 2:
                deltas = [1 + rng.randrange(3) for _ in range(Q - 1)]
            app[p] = (rng.randrange(Q), deltas)
            c2v[p] = [0] * Q
        fill_junk(rng, app, c2v)
        checks.append(Check(cols, nc, 0, app, c2v, "second_minimum", rng=rng))

    # Pairs win over singles when rows are cheap in different columns, so two
    # configurations write one output state of a column
    for _ in range(6):
        cols = sorted(rng.sample(range(COLS), rng.choice([3, 4, 6])))
        app = {}
        c2v = {}
        for p in cols:
            deltas = [50 + rng.randrange(14) for _ in range(Q - 1)]
            for e in rng.sample(range(Q - 1), 6):
                deltas[e] = rng.randrange(6)
            app[p] = (rng.randrange(Q), deltas)
            c2v[p] = [0] * Q
        fill_junk(rng, app, c2v)
        checks.append(Check(cols, 2, rng.choice([0, 1, 2]), app, c2v, "shared_state", rng=rng))
    return checks


# =============================================================================
# Checks seen while decoding the team's GF(32) code
# =============================================================================


def decode_checks(rng, count):
    import numpy as np
    code = Code.load(CODE)
    nrng = np.random.default_rng(rng.randrange(1 << 30))
    found = []
    while len(found) < count:
        info = [rng.randrange(Q) for _ in range(code.km)]
        frame = make_frame(code, code.encode(info), code.n, 0, 0, 0, rng.choice([1.0, 3.0]),
                           nrng)
        nc = rng.choice([1, 2])
        offset = rng.choice([0, 1, 2, 4])

        # Sample so that second-iteration checks, with regenerated old C2V, are kept too
        def keep(columns, perm, old, nc, offset, result):
            if len(found) >= count or rng.random() < 0.6:
                return
            app = {}
            c2v = {}
            for p, (z, u), vec in zip(columns, perm, old):
                app[p] = (z, to_deltas(z, u))
                c2v[p] = vec
            fill_junk(rng, app, c2v)
            kind = "decoded_later" if any(any(vec) for vec in old) else "decoded_first"
            found.append(Check(columns, nc, offset, app, c2v, kind, rng=rng))

        decode(code, recover(code, frame, 0, 0, 0), nc, 2, True, offset, trace=keep)
    return found[:count]


# =============================================================================
# Packing
# =============================================================================


def pack_sym(z, deltas):
    return z | sum(d << (COST_W * (e + 1)) for e, d in enumerate(deltas))


def pack_beat(check, beat):
    cols = range(LANES * beat, LANES * beat + LANES)
    col_en = sum(1 << k for k, p in enumerate(cols) if p in check.columns)
    coef = sum(check.coef[p] << (GF_W * k) for k, p in enumerate(cols))
    ctl = (1 << (CTL_W - 1) | beat << (CTL_W - 3) | col_en << (CTL_W - 11) | coef << 7
           | (check.nc == 2) << 6 | check.offset)
    app_word = 0
    c2v_word = 0
    for k, p in enumerate(cols):
        app_word |= pack_sym(*check.stored(p)) << (Q * COST_W * k)
        c2v_word |= sum(c << (C2V_W * a) for a, c in enumerate(check.c2v[p])) << (Q * C2V_W * k)
    return ctl << (BEAT_IN_W - CTL_W) | app_word << (LANES * Q * C2V_W) | c2v_word


def pack_row(row):
    devs = [col for col, _ in row.devs]
    dev0 = (1 << COL_W | devs[0]) if devs else 0
    dev1 = (1 << COL_W | devs[1]) if len(devs) > 1 else 0
    return row.w << 29 | dev1 << 23 | dev0 << 17 | row.m1 << 11 | row.m2 << 5 | row.idx1


def pack_expected(check, result):
    rec = result.record
    zp = sum(rec.zp[p] << (GF_W * p) for p in check.columns)
    rows = sum(pack_row(rec.rows[e - 1]) << (ROW_W * (e - 1)) for e in range(1, Q))
    rec_word = zp << (GF_W + (Q - 1) * ROW_W) | rec.beta << ((Q - 1) * ROW_W) | rows
    app_word = 0
    for p, (z, u) in zip(check.columns, result.app):
        zs, us = unpermute(GF, check.coef[p], (z, u))
        app_word |= pack_sym(zs, to_deltas(zs, us)) << (Q * COST_W * p)
    return (int(result.sat) << (1 + REC_W + COLS * Q * COST_W)
            | int(result.changed) << (REC_W + COLS * Q * COST_W)
            | rec_word << (COLS * Q * COST_W) | app_word)


def pack_permuted(check, result):
    """Permuted APP in and out of every present column, for the testbench's
    check of the package permutation functions."""
    app_in = 0
    app_out = 0
    for p, (z, u) in zip(check.columns, result.app):
        app_in |= pack_sym(*check.app[p]) << (Q * COST_W * p)
        app_out |= pack_sym(z, to_deltas(z, u)) << (Q * COST_W * p)
    return app_in << (COLS * Q * COST_W) | app_out


def self_check(rng):
    """The model's permutation against the field's definition, and its
    inverse, on random symbols."""
    for _ in range(200):
        h = rng.randrange(1, Q)
        z = rng.randrange(Q)
        u = [rng.randrange(256) for _ in range(Q)]
        u[z] = 0
        zp, up = permute(GF, h, (z, u))
        if zp != GF.mul(h, z) or any(up[GF.mul(h, a)] != u[a] for a in range(Q)):
            sys.exit("permutation does not map element a to h * a")
        if unpermute(GF, h, (zp, up)) != (z, u):
            sys.exit("inverse permutation does not undo the permutation")


# =============================================================================
# Main
# =============================================================================


def main():
    parser = argparse.ArgumentParser(description="write GF(32) check-node unit vectors")
    parser.add_argument("--out", required=True)
    parser.add_argument("--count", type=int, default=600)
    parser.add_argument("--seed", type=int, default=32)
    parser.add_argument("--decoded", type=int, default=120,
                        help="checks taken from decodes of the team's GF(32) code")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)
    self_check(rng)

    checks = directed(rng) + decode_checks(rng, args.decoded)
    while len(checks) < args.count:
        checks.append(later_visit(rng) if rng.random() < 0.4 else
                      first_visit(rng, c2v_mode=rng.choice(["zero", "zero", "random"])))

    stats = Stats()
    kinds = {}
    nc2_count = sat_count = changed_count = 0
    with open(os.path.join(args.out, "cnu32_in.hex"), "w") as fin, \
            open(os.path.join(args.out, "cnu32_exp.hex"), "w") as fexp, \
            open(os.path.join(args.out, "cnu32_perm.hex"), "w") as fperm:
        for check in checks:
            result = check.model()
            stats.add(result.stats)
            kinds[check.kind] = kinds.get(check.kind, 0) + 1
            nc2_count += check.nc == 2
            sat_count += result.sat
            changed_count += result.changed
            for beat in range(BEATS):
                fin.write(f"{pack_beat(check, beat):0{(BEAT_IN_W + 3) // 4}x}\n")
            fexp.write(f"{pack_expected(check, result):0{(EXP_W + 3) // 4}x}\n")
            fperm.write(f"{pack_permuted(check, result):0{PERM_W // 4}x}\n")
    with open(os.path.join(args.out, "cnu32_count.hex"), "w") as handle:
        handle.write(f"{len(checks):08x}\n")

    print(f"{len(checks)} checks ({', '.join(f'{k} {v}' for k, v in sorted(kinds.items()))}): "
          f"nc 2 in {nc2_count}, satisfied {sat_count}, changed {changed_count}, equation "
          f"(11) and select agree on {stats.select_agree}, single deviation on entry zero "
          f"{stats.single_on_zero}, output from m2 {stats.fill_m2}, shared output states "
          f"{stats.shared_state}, pair wins {stats.pair_wins}, V2C saturated "
          f"{stats.sat_v2c}, m1 = m2 ties {stats.ties_idx1}")
    for name in ("single_on_zero", "fill_m2", "shared_state", "pair_wins", "sat_v2c",
                 "ties_idx1"):
        if getattr(stats, name) == 0:
            sys.exit(f"corner case {name} not reached")


if __name__ == "__main__":
    main()
