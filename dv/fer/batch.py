# =============================================================================
# batch.py : layered EMS decoders vectorized over frames
# =============================================================================

from dataclasses import dataclass

import numpy as np

from model.checknode import C2V_MAX, COST_MAX
from model.decoder import NO_RULES, RULE_FROZEN, RULE_NONE, RULE_STALL, RULE_THRESHOLD
from model.gf import field
from model.ratematch import buffer_length, buffer_position

# Cost of the excluded elements of a shortened symbol in the floating model.
# Channel costs stay below a few hundred nats, so this acts as infinity while
# keeping every difference finite.
FLOAT_CERTAIN = 1.0e4


# =============================================================================
# Code layout
# =============================================================================

@dataclass
class Layer:
    symbols: np.ndarray     # (Z, dc) symbol index per check and column
    gather: np.ndarray      # (Z, dc, q) flat APP index of U[a] = Q_n[h^-1 a]
    scatter: np.ndarray     # (Z, dc, q) flat APP index of Q_n[c]
    unpermute: np.ndarray   # (dc, q) U_new index h c for Q_n[c]
    mul_coef: np.ndarray    # (dc, q) h z
    mul_inv: np.ndarray     # (dc, q) h^-1 z


class Layout:
    """Per-layer index tables of a code for whole-layer updates."""

    def __init__(self, code):
        gf = field(code.q)
        q = code.q
        self.code = code
        self.q = q
        self.layers = []
        mul = np.array(gf.mul_table, dtype=np.int64)
        for row in range(code.mb):
            blocks = code.row_blocks(row)
            checks = np.arange(code.z)
            symbols = np.stack([col * code.z + (checks + shift) % code.z
                                for col, shift, _ in blocks], axis=1)
            coefs = [coef for _, _, coef in blocks]
            inverses = [gf.inv(coef) for coef in coefs]
            permute = np.array([[gf.mul(inv, a) for a in range(q)] for inv in inverses])
            unpermute = np.array([[gf.mul(coef, c) for c in range(q)] for coef in coefs])
            gather = symbols[:, :, None] * q + permute[None, :, :]
            scatter = symbols[:, :, None] * q + np.arange(q)[None, None, :]
            self.layers.append(Layer(symbols=symbols, gather=gather, scatter=scatter,
                                     unpermute=unpermute, mul_coef=mul[coefs],
                                     mul_inv=mul[inverses]))

        # Pairs a < b of nonzero delta rows with a xor b = e, in increasing a
        rows = np.arange(1, q)
        pair_a = []
        pair_b = []
        for e in rows:
            pairs = [(a, a ^ e) for a in rows if a < (a ^ e)]
            pair_a.append([a - 1 for a, _ in pairs])
            pair_b.append([b - 1 for _, b in pairs])
        self.pair_a = np.array(pair_a, dtype=np.int64)
        self.pair_b = np.array(pair_b, dtype=np.int64)


# =============================================================================
# Number formats
# =============================================================================

@dataclass(frozen=True)
class Format:
    fixed: bool
    offset: float

    @property
    def dtype(self):
        return np.int32 if self.fixed else np.float64

    def v2c(self, values):
        return np.minimum(values, COST_MAX) if self.fixed else values

    def delta(self, values):
        return np.minimum(values, C2V_MAX) if self.fixed else values

    def app(self, values):
        return np.minimum(values, COST_MAX) if self.fixed else values

    @property
    def never(self):
        return np.iinfo(np.int32).max // 4 if self.fixed else np.inf


def fixed_format(offset):
    return Format(fixed=True, offset=int(offset))


def float_format(offset):
    return Format(fixed=False, offset=float(offset))


# =============================================================================
# Rate recovery
# =============================================================================

def recover(code, frames, k0, s, p, fmt):
    """APP costs (B, N, q) and decisions (B, N) from frames of costs (B, E, q)."""
    q = code.q
    batch, length_e, _ = frames.shape
    length = buffer_length(code, s, p)
    positions = np.array([buffer_position(code, s, p, (k0 + f) % length)
                          for f in range(length_e)])
    app = np.zeros((batch, code.n, q), dtype=fmt.dtype)
    seen = np.zeros(code.n, dtype=bool)

    # Repeats are added one pass of the buffer at a time, in frame order
    received = frames - frames.min(axis=2, keepdims=True)
    for start in range(0, length_e, length):
        where = positions[start:start + length]
        part = received[:, start:start + length, :].astype(fmt.dtype)
        fresh = ~seen[where]
        total = np.where(fresh[None, :, None], part, app[:, where, :] + part)
        total = total - total.min(axis=2, keepdims=True)
        app[:, where, :] = fmt.app(total)
        seen[where] = True

    shortened = np.arange(code.km - s, code.km)
    certain = COST_MAX if fmt.fixed else FLOAT_CERTAIN
    app[:, shortened, :] = certain
    app[:, shortened, 0] = 0
    decisions = app.argmin(axis=2)
    return app, decisions


# =============================================================================
# Check-node layer
# =============================================================================

def layer_update(layout, layer, app, decisions, old, nc, fmt):
    """Update every check of one layer for all frames. Returns the new C2V
    messages, the checks not satisfied as read (B,) and the changed flags (B,)."""
    q = layout.q
    batch = app.shape[0]
    flat = app.reshape(batch, -1)
    dc = layer.symbols.shape[1]
    columns = np.arange(dc)

    # V2C and delta domain
    permuted = flat[:, layer.gather]
    read = layer.mul_coef[columns[None, None, :], decisions[:, layer.symbols]]
    diff = permuted - old if old is not None else permuted
    v2c = fmt.v2c(diff - diff.min(axis=3, keepdims=True))
    zp = v2c.argmin(axis=3)
    rows = np.arange(1, q)
    delta = fmt.delta(np.take_along_axis(v2c, zp[..., None] ^ rows, axis=3))
    beta = np.bitwise_xor.reduce(zp, axis=2)

    # Two minima per delta row
    idx1 = delta.argmin(axis=2)
    m1 = np.take_along_axis(delta, idx1[:, :, None, :], axis=2)[:, :, 0, :]
    masked = delta.copy()
    np.put_along_axis(masked, idx1[:, :, None, :], fmt.never, axis=2)
    idx2 = masked.argmin(axis=2)
    m2 = np.take_along_axis(delta, idx2[:, :, None, :], axis=2)[:, :, 0, :]

    # Extra column
    dev_first = idx1.copy()
    dev_second = np.full_like(idx1, -1)
    best = m1
    if nc == 2:
        pa = layout.pair_a
        pb = layout.pair_b
        m1a, m1b = m1[..., pa], m1[..., pb]
        m2a, m2b = m2[..., pa], m2[..., pb]
        i1a, i1b = idx1[..., pa], idx1[..., pb]
        i2a, i2b = idx2[..., pa], idx2[..., pb]
        same = i1a == i1b
        first_sum = np.where(same, m1a + m2b, m1a + m1b)
        first_second = np.where(same, i2b, i1b)
        second_sum = np.where(same, m2a + m1b, fmt.never)
        sums = np.stack([first_sum, second_sum], axis=-1).reshape(*first_sum.shape[:-1], -1)
        col_a = np.stack([i1a, i2a], axis=-1).reshape(sums.shape)
        col_b = np.stack([first_second, i1b], axis=-1).reshape(sums.shape)
        sums = np.concatenate([m1[..., None], sums], axis=-1)
        col_a = np.concatenate([idx1[..., None], col_a], axis=-1)
        col_b = np.concatenate([np.full_like(idx1, -1)[..., None], col_b], axis=-1)
        win = sums.argmin(axis=-1)[..., None]
        best = np.take_along_axis(sums, win, axis=-1)[..., 0]
        dev_first = np.take_along_axis(col_a, win, axis=-1)[..., 0]
        dev_second = np.take_along_axis(col_b, win, axis=-1)[..., 0]
    extra = fmt.delta(best)

    # Output select, offset and normal domain
    column = columns[None, None, :, None]
    deviates = (dev_first[:, :, None, :] == column) | (dev_second[:, :, None, :] == column)
    fill = np.where(idx1[:, :, None, :] == column, m2[:, :, None, :], m1[:, :, None, :])
    out = np.where(deviates, fill, extra[:, :, None, :])
    out = np.maximum(out - fmt.offset, 0)
    out = np.concatenate([np.zeros_like(out[..., :1]), out], axis=3)
    base = (beta[:, :, None] ^ zp)[..., None] ^ np.arange(q)
    c2v = np.take_along_axis(out, base, axis=3)

    # APP update
    total = v2c + c2v
    total = fmt.app(total - total.min(axis=3, keepdims=True))
    z_new = total.argmin(axis=3)
    stored = np.take_along_axis(total, np.broadcast_to(layer.unpermute, total.shape), axis=3)
    flat[:, layer.scatter] = stored
    decisions[:, layer.symbols] = layer.mul_inv[columns[None, None, :], z_new]

    unsat = np.count_nonzero(np.bitwise_xor.reduce(read, axis=2), axis=1)
    changed = (z_new != read).any(axis=(1, 2))
    return c2v, unsat, changed


def checks_satisfied(layout, decisions):
    ok = np.ones(decisions.shape[0], dtype=bool)
    for layer in layout.layers:
        columns = np.arange(layer.symbols.shape[1])
        terms = layer.mul_coef[columns[None, None, :], decisions[:, layer.symbols]]
        ok &= (np.bitwise_xor.reduce(terms, axis=2) == 0).all(axis=1)
    return ok


# =============================================================================
# Decoder
# =============================================================================

@dataclass
class BatchResult:
    decisions: np.ndarray   # (B, N)
    iters: np.ndarray       # (B,)
    ok: np.ndarray          # (B,)
    rule: np.ndarray        # (B,) rule that stopped the frame, RULE_NONE for none
    u_last: np.ndarray      # (B,) U of the last iteration run


def rule_fired(rules, unsat, changed):
    """First rule whose condition holds after the last iteration of the
    histories (frames, i) of U_j and C_j, per frame, whatever U_i."""
    frames, i = unsat.shape
    rule = np.full(frames, RULE_NONE)

    # Written in reverse precedence so that the first rule that holds is kept
    if rules.frozen and i >= rules.frozen:
        rule[~changed[:, i - rules.frozen:].any(axis=1)] = RULE_FROZEN
    if rules.threshold_iter == i:
        rule[unsat[:, -1] > rules.threshold_count] = RULE_THRESHOLD
    if rules.stall and i > rules.stall:
        window = unsat[:, i - rules.stall:].min(axis=1)
        rule[window >= unsat[:, :i - rules.stall].min(axis=1)] = RULE_STALL
    return rule


def decode(layout, app, decisions, nc, cap, fmt, et_disable=False, rules=NO_RULES):
    """Layered decode of B frames. Frames that stop early leave the batch, so
    the rest of the work shrinks as the frames converge."""
    batch = app.shape[0]
    result = BatchResult(decisions=decisions.copy(), iters=np.full(batch, cap),
                         ok=np.zeros(batch, dtype=bool), rule=np.full(batch, RULE_NONE),
                         u_last=np.zeros(batch, dtype=np.int64))
    unsat_seen = np.zeros((batch, cap), dtype=np.int64)
    changed_seen = np.zeros((batch, cap), dtype=bool)
    live = np.arange(batch)
    app = app.copy()
    decisions = decisions.copy()
    old = [None] * len(layout.layers)

    for k in range(1, cap + 1):
        unsat = np.zeros(live.size, dtype=np.int64)
        any_changed = np.zeros(live.size, dtype=bool)
        for number, layer in enumerate(layout.layers):
            old[number], layer_unsat, changed = layer_update(layout, layer, app, decisions,
                                                             old[number], nc, fmt)
            unsat += layer_unsat
            any_changed |= changed
        unsat_seen[live, k - 1] = unsat
        changed_seen[live, k - 1] = any_changed
        result.u_last[live] = unsat
        if k == cap:
            break

        # Syndrome stop, then a rule while some check fails
        success = (unsat == 0) & ~any_changed & (not et_disable)
        rule = rule_fired(rules, unsat_seen[live, :k], changed_seen[live, :k])
        rule[unsat == 0] = RULE_NONE
        done = success | (rule != RULE_NONE)
        if done.any():
            where = live[done]
            result.decisions[where] = decisions[done]
            result.iters[where] = k
            result.rule[where] = rule[done]
            passed = checks_satisfied(layout, decisions[done])
            result.ok[where] = success[done] | (any_changed[done] & passed)
            keep = ~done
            live = live[keep]
            app = app[keep]
            decisions = decisions[keep]
            old = [message[keep] for message in old]
            unsat = unsat[keep]
            any_changed = any_changed[keep]
        if live.size == 0:
            return result

    # Iteration cap, with the check-only pass after a change
    result.decisions[live] = decisions
    result.ok[live] = np.where(any_changed, checks_satisfied(layout, decisions), unsat == 0)
    return result


# =============================================================================
# Encoder
# =============================================================================

def encode(code, info):
    """Staircase encoding of B information words (B, Km) into (B, N)."""
    gf = field(code.q)
    mul = np.array(gf.mul_table, dtype=np.int64)
    batch = info.shape[0]
    z = code.z
    first = code.nb - code.mb
    word = np.zeros((batch, code.n), dtype=np.int64)
    word[:, :code.km] = info
    checks = np.arange(z)
    for row in range(code.mb):
        target = first + row
        shift_t, coef_t = code.blocks[(row, target)]
        acc = np.zeros((batch, z), dtype=np.int64)
        for col, shift, coef in code.row_blocks(row):
            if col != target:
                acc ^= mul[coef][word[:, col * z + (checks + shift) % z]]
        word[:, target * z + (checks + shift_t) % z] = mul[gf.inv(coef_t)][acc]
    return word
