# =============================================================================
# decoder.py : layered decoder, termination and iteration count
# =============================================================================

from dataclasses import dataclass, field as dc_field

from .checknode import Stats, check_node, regen
from .gf import field


@dataclass
class DecodeResult:
    decisions: list
    iters: int
    ok: bool
    early: bool
    check_pass: bool
    history: list = dc_field(default_factory=list)   # (all satisfied, any changed) per iteration
    stats: Stats = dc_field(default_factory=Stats)


def permute(gf, coef, sym):
    z, costs = sym
    q = gf.q
    inv = gf.inv(coef)
    return (gf.mul(coef, z), [costs[gf.mul(inv, a)] for a in range(q)])


def unpermute(gf, coef, sym):
    z_perm, u = sym
    return (gf.mul(gf.inv(coef), z_perm), [u[gf.mul(coef, c)] for c in range(gf.q)])


def checks_satisfied(code, app):
    gf = field(code.q)
    for row in range(code.mb):
        for r in range(code.z):
            acc = 0
            for _, n, coef in code.check_symbols(row, r):
                acc ^= gf.mul(coef, app[n][0])
            if acc:
                return False
    return True


def decode(code, app, nc, cap, et_disable, offset, trace=None):
    """Run the layered decode on a list of (z, costs) symbols, updated in place."""
    gf = field(code.q)
    layers = [[code.check_symbols(row, r) for r in range(code.z)] for row in range(code.mb)]
    records = {}
    sent = {}
    stats = Stats()
    history = []
    any_changed = False
    all_sat = True

    for k in range(1, cap + 1):
        all_sat = True
        any_changed = False
        for row, checks in enumerate(layers):
            for r, edges in enumerate(checks):
                columns = [col for col, _, _ in edges]
                perm = [permute(gf, coef, app[n]) for _, n, coef in edges]
                if k == 1:
                    old = [[0] * code.q for _ in edges]
                else:
                    rec = records[(row, r)]
                    old = [regen(rec, col, offset) for col in columns]
                    if old != sent[(row, r)]:
                        raise AssertionError(f"old C2V of check {row},{r} is not the one sent")
                res = check_node(code.q, columns, perm, old, nc, offset)
                if trace is not None:
                    trace(columns, perm, old, nc, offset, res)
                stats.add(res.stats)
                records[(row, r)] = res.record
                sent[(row, r)] = res.c2v
                all_sat &= res.sat
                any_changed |= res.changed
                for (_, n, coef), sym in zip(edges, res.app):
                    app[n] = unpermute(gf, coef, sym)
                    if app[n][1].index(0) != app[n][0]:
                        stats.z_not_lowest += 1
        history.append((all_sat, any_changed))
        if not et_disable and all_sat and not any_changed:
            return DecodeResult([z for z, _ in app], k, True, True, False, history, stats)

    if not any_changed:
        ok = all_sat
        check_pass = False
    else:
        ok = checks_satisfied(code, app)
        check_pass = True
    return DecodeResult([z for z, _ in app], cap, ok, False, check_pass, history, stats)
