# =============================================================================
# decoder.py : layered decoder, termination and iteration count
# =============================================================================

from dataclasses import dataclass, field as dc_field

import numpy as np

from .checknode import C2V_MAX, COST_MAX, OFFSET_MAX, UNSET, ModelError, Stats, check_node, regen
from .gf import field


# Rules of a set, numbered as in the record's rule field
RULE_NONE = 0
RULE_STALL = 1
RULE_THRESHOLD = 2
RULE_FROZEN = 3
RULE_NAMES = {RULE_NONE: "none", RULE_STALL: "stall", RULE_THRESHOLD: "threshold",
              RULE_FROZEN: "frozen"}


@dataclass
class EtRules:
    """One ET_SET register: every rule is off while its setting is 0."""
    stall: int = 0              # window W
    frozen: int = 0             # count F
    threshold_iter: int = 0     # iteration I_T
    threshold_count: int = 0    # count T

    @classmethod
    def from_word(cls, word):
        return cls(stall=word & 0xF, frozen=word >> 4 & 0xF, threshold_iter=word >> 8 & 0x1F,
                   threshold_count=word >> 16 & 0x3FF)

    def word(self):
        return (self.stall & 0xF | (self.frozen & 0xF) << 4 | (self.threshold_iter & 0x1F) << 8
                | (self.threshold_count & 0x3FF) << 16)

    def conditions(self, unsat, changed):
        """Rules whose condition holds at the end of the last iteration of the
        lists, in precedence order, whatever U_i. unsat and changed hold U_j
        and C_j from j = 1."""
        i = len(unsat)
        held = []
        w = self.stall
        if w and i > w and all(u >= min(unsat[:i - w]) for u in unsat[i - w:]):
            held.append(RULE_STALL)
        if self.threshold_iter and i == self.threshold_iter and unsat[-1] > self.threshold_count:
            held.append(RULE_THRESHOLD)
        f = self.frozen
        if f and i >= f and not any(changed[i - f:]):
            held.append(RULE_FROZEN)
        return held

    def __str__(self):
        return (f"W {self.stall} F {self.frozen} I_T {self.threshold_iter} "
                f"T {self.threshold_count}")


NO_RULES = EtRules()


@dataclass
class DecodeResult:
    decisions: list
    iters: int
    ok: bool
    early: bool
    check_pass: bool
    history: list = dc_field(default_factory=list)   # (all satisfied, any changed) per iteration
    stats: Stats = dc_field(default_factory=Stats)
    unsat: list = dc_field(default_factory=list)     # U_i per iteration
    rule: int = RULE_NONE
    events: set = dc_field(default_factory=set)      # ET_EVENTS met on the way

    @property
    def u_last(self):
        return self.unsat[-1] if self.unsat else 0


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


def decode(code, app, nc, cap, et_disable, offset, trace=None, rules=NO_RULES):
    """Run the layered decode on a list of (z, costs) symbols, updated in place."""
    if trace is not None:
        return decode_checks(code, app, nc, cap, et_disable, offset, trace, rules)
    return decode_layers(code, app, nc, cap, et_disable, offset, rules)


# =============================================================================
# Termination
# =============================================================================

# Outcomes that the record does not show, in the bit order of the
# testbench's et_cover command
ET_EVENTS = ("rule_check_pass_fail", "success_over_rule", "cap_over_rule", "rules_at_once",
             "rule_u_zero")


class Stop:
    """Iteration outcomes and the decision taken at the end of each."""

    def __init__(self, cap, et_disable, rules):
        self.cap = cap
        self.et_disable = et_disable
        self.rules = rules or NO_RULES
        self.history = []
        self.unsat = []
        self.changed = []
        self.rule = RULE_NONE
        self.events = set()

    def end_iteration(self, unsat, changed):
        """'success', 'cap', 'rule' or None to go on."""
        self.history.append((unsat == 0, changed))
        self.unsat.append(unsat)
        self.changed.append(changed)
        held = self.rules.conditions(self.unsat, self.changed)
        if not self.et_disable and unsat == 0 and not changed:
            if held:
                self.events.add("success_over_rule")
            return "success"
        if len(self.unsat) == self.cap:
            if held and unsat:
                self.events.add("cap_over_rule")
            return "cap"
        if held and not unsat:
            self.events.add("rule_u_zero")
            return None
        if len(held) > 1:
            self.events.add("rules_at_once")
        self.rule = held[0] if held else RULE_NONE
        return "rule" if self.rule else None

    def result(self, outcome, decisions, code, app, stats):
        """Result after the iteration that ended with `outcome`. The
        check-only pass runs when a decision changed in that iteration."""
        iters = len(self.unsat)
        changed = self.changed[-1]
        if outcome == "success":
            ok, check_pass = True, False
        elif not changed:
            ok, check_pass = self.unsat[-1] == 0, False
        else:
            ok, check_pass = checks_satisfied(code, app), True
        if outcome == "rule" and check_pass and not ok:
            self.events.add("rule_check_pass_fail")
        return DecodeResult(decisions, iters, ok, outcome == "success", check_pass, self.history,
                            stats, self.unsat, self.rule, self.events)


# =============================================================================
# One check at a time, with a trace of every check
# =============================================================================

def decode_checks(code, app, nc, cap, et_disable, offset, trace=None, rules=NO_RULES):
    gf = field(code.q)
    layers = [[code.check_symbols(row, r) for r in range(code.z)] for row in range(code.mb)]
    records = {}
    sent = {}
    stats = Stats()
    stop = Stop(cap, et_disable, rules)

    for k in range(1, cap + 1):
        unsat = 0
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
                unsat += not res.sat
                any_changed |= res.changed
                for (_, n, coef), sym in zip(edges, res.app):
                    app[n] = unpermute(gf, coef, sym)
                    if app[n][1].index(0) != app[n][0]:
                        stats.z_not_lowest += 1
        outcome = stop.end_iteration(unsat, any_changed)
        if outcome:
            return stop.result(outcome, [z for z, _ in app], code, app, stats)
    raise ModelError("decode ran past its cap")


# =============================================================================
# All checks of a layer at once
# =============================================================================

# The Z checks of one block row share no symbol, so updating them together
# gives the same messages as updating them one by one. Every step below is the
# step of check_node on arrays indexed (check, column, entry), with the same
# equation (11) fill, select agreement, regeneration and statistics.

@dataclass
class LayerTable:
    columns: list           # block columns in ascending order
    symbols: np.ndarray     # (Z, dc) symbol index
    gather: np.ndarray      # (dc, q) U[a] = Q[h^-1 a]
    scatter: np.ndarray     # (dc, q) Q[c] = U_new[h c]
    mul_coef: np.ndarray    # (dc, q) h z
    mul_inv: np.ndarray     # (dc, q) h^-1 z


@dataclass
class LayerRecord:
    w: np.ndarray           # (Z, q-1) clamped extra column value per delta row
    dev_first: np.ndarray   # (Z, q-1) column of the first deviation
    dev_second: np.ndarray  # (Z, q-1) column of the second deviation, -1 for none
    m1: np.ndarray          # (Z, q-1)
    m2: np.ndarray          # (Z, q-1)
    idx1: np.ndarray        # (Z, q-1) column of m1
    zp: np.ndarray          # (Z, dc)
    beta: np.ndarray        # (Z,)


class CodeTables:
    def __init__(self, code):
        gf = field(code.q)
        q = code.q
        mul = np.array(gf.mul_table, dtype=np.int64)
        checks = np.arange(code.z)
        self.layers = []
        for row in range(code.mb):
            blocks = code.row_blocks(row)
            symbols = np.stack([col * code.z + (checks + shift) % code.z
                                for col, shift, _ in blocks], axis=1)
            coefs = [coef for _, _, coef in blocks]
            inverses = [gf.inv(coef) for coef in coefs]
            self.layers.append(LayerTable(columns=[col for col, _, _ in blocks],
                                          symbols=symbols, gather=mul[inverses],
                                          scatter=mul[coefs], mul_coef=mul[coefs],
                                          mul_inv=mul[inverses]))

        # Pairs a < b of nonzero delta rows with a xor b = e, in increasing a
        pair_a = []
        pair_b = []
        for e in range(1, q):
            pairs = [(a, a ^ e) for a in range(1, q) if a ^ e > a]
            pair_a.append([a for a, _ in pairs])
            pair_b.append([b for _, b in pairs])
        self.pair_a = np.array(pair_a, dtype=np.int64).reshape(q - 1, -1)
        self.pair_b = np.array(pair_b, dtype=np.int64).reshape(q - 1, -1)


_TABLES = {}


def code_tables(code):
    key = (code.q, code.z, code.nb, code.mb, tuple(sorted(code.blocks.items())))
    if key not in _TABLES:
        _TABLES[key] = CodeTables(code)
    return _TABLES[key]


def count(mask):
    return int(np.count_nonzero(mask))


def regen_layer(record, q, offset):
    """C2V (Z, dc, q) of every column in the normal domain, from the record."""
    checks, dc = record.zp.shape
    column = np.arange(dc)[None, :, None]
    deviates = ((record.dev_first[:, None, :] == column)
                | (record.dev_second[:, None, :] == column))
    chosen = np.where(deviates,
                      np.where(record.idx1[:, None, :] == column,
                               record.m2[:, None, :], record.m1[:, None, :]),
                      record.w[:, None, :])
    delta = np.zeros((checks, dc, q), dtype=np.int64)
    delta[:, :, 1:] = np.maximum(chosen - offset, 0)
    base = record.beta[:, None] ^ record.zp
    return np.take_along_axis(delta, base[:, :, None] ^ np.arange(q), axis=2)


def layer_update(tables, layer, costs, decisions, old, q, nc, offset, stats):
    """Update the costs (N, q) and decisions (N,) through one layer. Returns the
    C2V sent, the C2V regenerated from the record, the number of checks not
    satisfied as read and whether any decision changed."""
    symbols = layer.symbols
    checks, dc = symbols.shape
    stats.checks += checks
    column = np.arange(dc)
    rows = np.arange(1, q)

    # Permuted APP
    app = np.take_along_axis(costs[symbols], np.broadcast_to(layer.gather, (checks, dc, q)),
                             axis=2)
    z_read = layer.mul_coef[column[None, :], decisions[symbols]]

    # V2C and delta domain
    diff = app - old
    low = diff.min(axis=2)
    stats.sat_v2c += count(diff.max(axis=2) - low > COST_MAX)
    v2c8 = np.minimum(diff - low[:, :, None], COST_MAX)
    zps = v2c8.argmin(axis=2)
    du = np.minimum(np.take_along_axis(v2c8, zps[:, :, None] ^ rows, axis=2), C2V_MAX)
    beta = np.bitwise_xor.reduce(zps, axis=1)

    # Two minima per delta row
    i1 = du.argmin(axis=1)
    m1 = np.take_along_axis(du, i1[:, None, :], axis=1)[:, 0, :]
    masked = du.copy()
    np.put_along_axis(masked, i1[:, None, :], UNSET * 4, axis=1)
    i2 = masked.argmin(axis=1)
    m2 = np.take_along_axis(du, i2[:, None, :], axis=1)[:, 0, :]
    stats.ties_idx1 += count(m1 == m2)

    # Extra column. The first candidate of the lowest sum wins, the row
    # minimum ahead of every pair, as with strict comparisons in order.
    best_sum = m1
    dev_first = i1
    row_first = np.broadcast_to(rows, i1.shape)
    dev_second = np.full_like(i1, -1)
    row_second = np.zeros_like(i1)
    if nc == 2 and tables.pair_a.shape[1]:
        pa = tables.pair_a - 1
        pb = tables.pair_b - 1
        m1a, m1b, m2a, m2b = m1[:, pa], m1[:, pb], m2[:, pa], m2[:, pb]
        i1a, i1b, i2a, i2b = i1[:, pa], i1[:, pb], i2[:, pa], i2[:, pb]
        same = i1a == i1b
        never = np.full_like(m1a, UNSET * 4)

        def interleave(first, second, head):
            both = np.stack([first, second], axis=-1).reshape(*first.shape[:-1], -1)
            return np.concatenate([head[..., None], both], axis=-1)

        sums = interleave(np.where(same, m1a + m2b, m1a + m1b),
                          np.where(same, m2a + m1b, never), m1)
        col_a = interleave(i1a, i2a, i1)
        col_b = interleave(np.where(same, i2b, i1b), i1b, np.full_like(i1, -1))
        shape = (checks, q - 1, tables.pair_a.shape[1])
        row_a = interleave(np.broadcast_to(tables.pair_a, shape),
                           np.broadcast_to(tables.pair_a, shape), row_first)
        row_b = interleave(np.broadcast_to(tables.pair_b, shape),
                           np.broadcast_to(tables.pair_b, shape), np.zeros_like(i1))
        win = sums.argmin(axis=2)[:, :, None]
        best_sum = np.take_along_axis(sums, win, axis=2)[:, :, 0]
        dev_first = np.take_along_axis(col_a, win, axis=2)[:, :, 0]
        dev_second = np.take_along_axis(col_b, win, axis=2)[:, :, 0]
        row_first = np.take_along_axis(row_a, win, axis=2)[:, :, 0]
        row_second = np.take_along_axis(row_b, win, axis=2)[:, :, 0]
    pair = dev_second >= 0
    stats.pair_wins += count(pair)
    dw = np.minimum(best_sum, C2V_MAX)

    # Equation (11) with the initial value, then the fill
    cols = column[None, :, None]
    deviates = (dev_first[:, None, :] == cols) | (dev_second[:, None, :] == cols)
    dv = np.full((checks, dc, q), UNSET, dtype=np.int64)
    dv[:, :, 0] = 0
    dv[:, :, 1:] = np.where(deviates, UNSET, dw[:, None, :])
    writes = np.zeros((checks, dc, q), dtype=np.int64)
    check_index = np.arange(checks)[:, None]
    for dev, row_dev in ((dev_first, row_first), (dev_second, row_second)):
        present = dev >= 0
        target = row_dev ^ rows
        stats.single_on_zero += count(present & (target == 0))
        live = present & (target != 0)
        check_at = np.broadcast_to(check_index, dev.shape)[live]
        dev_at = dev[live]
        target_at = target[live]
        value = best_sum[live] - du[check_at, dev_at, row_dev[live] - 1]
        flat = (check_at * dc + dev_at) * q + target_at
        np.minimum.at(dv.reshape(-1), flat, value)
        np.add.at(writes.reshape(-1), flat, 1)
    stats.shared_state += count(writes[:, :, 1:] > 1)
    unset = dv[:, :, 1:] == UNSET
    own = i1[:, None, :] == cols
    stats.fill_m1 += count(unset & ~own)
    stats.fill_m2 += count(unset & own)
    fill = np.where(own, m2[:, None, :], m1[:, None, :])
    dv[:, :, 1:] = np.where(unset, fill, dv[:, :, 1:])

    # Select form must agree entry by entry
    record = LayerRecord(w=dw, dev_first=dev_first, dev_second=dev_second, m1=m1, m2=m2,
                         idx1=i1, zp=zps, beta=beta)
    chosen = np.where(deviates, np.where(own, m2[:, None, :], m1[:, None, :]), dw[:, None, :])
    stats.entries_compared += checks * dc * (q - 1)
    wrong = np.argwhere(chosen != dv[:, :, 1:])
    if wrong.size:
        r, p, e = (int(x) for x in wrong[0])
        raise ModelError(f"equation (11) gives {dv[r, p, e + 1]}, select gives "
                         f"{chosen[r, p, e]} at column {layer.columns[p]} row {e + 1}")
    stats.select_agree += checks

    # Offset, normal domain, APP update
    dvo = np.maximum(dv - offset, 0)
    dvo[:, :, 0] = 0
    base = beta[:, None] ^ zps
    c2v = np.take_along_axis(dvo, base[:, :, None] ^ np.arange(q), axis=2)
    total = v2c8 + c2v
    u_new = np.minimum(total - total.min(axis=2, keepdims=True), COST_MAX)
    z_new = u_new.argmin(axis=2)
    unsat = count(np.bitwise_xor.reduce(z_read, axis=1))
    changed = bool((z_new != z_read).any())
    regenerated = regen_layer(record, q, offset)
    if not np.array_equal(regenerated, c2v):
        raise ModelError(f"regenerated C2V differs in block row of columns {layer.columns}")

    stored = np.take_along_axis(u_new, np.broadcast_to(layer.scatter, (checks, dc, q)), axis=2)
    z_stored = layer.mul_inv[column[None, :], z_new]
    costs[symbols] = stored
    decisions[symbols] = z_stored
    stats.z_not_lowest += count(stored.argmin(axis=2) != z_stored)
    return c2v, regenerated, unsat, changed


def decode_layers(code, app, nc, cap, et_disable, offset, rules=NO_RULES):
    if nc not in (1, 2):
        raise ModelError(f"nc {nc}")
    if not 0 <= offset <= OFFSET_MAX:
        raise ModelError(f"offset {offset}")
    tables = code_tables(code)
    q = code.q
    for layer in tables.layers:
        if layer.symbols.shape[1] < 2:
            raise ModelError("check with fewer than two columns")
    costs = np.array([c for _, c in app], dtype=np.int64).reshape(code.n, q)
    decisions = np.array([z for z, _ in app], dtype=np.int64)
    regenerated = [None] * len(tables.layers)
    sent = [None] * len(tables.layers)
    stats = Stats()
    stop = Stop(cap, et_disable, rules)

    def write_back():
        for n, (z, vec) in enumerate(zip(decisions.tolist(), costs.tolist())):
            app[n] = (z, vec)
        return [z for z, _ in app]

    for k in range(1, cap + 1):
        unsat = 0
        any_changed = False
        for number, layer in enumerate(tables.layers):
            if k == 1:
                old = np.zeros((code.z, layer.symbols.shape[1], q), dtype=np.int64)
            else:
                old = regenerated[number]
                if not np.array_equal(old, sent[number]):
                    raise AssertionError(f"old C2V of block row {number} is not the one sent")
            sent[number], regenerated[number], layer_unsat, changed = layer_update(
                tables, layer, costs, decisions, old, q, nc, offset, stats)
            unsat += layer_unsat
            any_changed |= changed
        outcome = stop.end_iteration(unsat, any_changed)
        if outcome:
            return stop.result(outcome, write_back(), code, app, stats)
    raise ModelError("decode ran past its cap")
