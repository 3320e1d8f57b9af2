# =============================================================================
# checknode.py : trellis EMS check node with extra column
# =============================================================================

from dataclasses import dataclass, field as dc_field

COST_MAX = 255
C2V_MAX = 63
OFFSET_MAX = 63
UNSET = C2V_MAX + 1


class ModelError(AssertionError):
    pass


def normalize(costs, limit=COST_MAX):
    low = min(costs)
    return [min(c - low, limit) for c in costs]


def hard_decision(costs):
    return costs.index(min(costs))


# =============================================================================
# Record
# =============================================================================

@dataclass
class Row:
    w: int
    devs: list          # [(column, delta row)], first entry is dev0
    m1: int
    m2: int
    idx1: int
    idx2: int
    sum_full: int


@dataclass
class Record:
    q: int
    rows: list          # rows[e - 1] for e = 1 .. q-1
    zp: dict            # column -> z_p
    beta: int

    def deviates(self, e, column):
        return any(col == column for col, _ in self.rows[e - 1].devs)


def select(row, column):
    if not any(col == column for col, _ in row.devs):
        return row.w
    if row.idx1 == column:
        return row.m2
    return row.m1


def clamp_offset(value, offset):
    return max(value - offset, 0)


def to_normal(q, dv, beta, zp):
    vec = [0] * q
    base = beta ^ zp
    for e in range(1, q):
        vec[base ^ e] = dv[e]
    return vec


def regen(record, column, offset):
    q = record.q
    dv = [0] + [clamp_offset(select(record.rows[e - 1], column), offset) for e in range(1, q)]
    return to_normal(q, dv, record.beta, record.zp[column])


# =============================================================================
# Statistics
# =============================================================================

@dataclass
class Stats:
    checks: int = 0
    select_agree: int = 0
    entries_compared: int = 0
    fill_m1: int = 0
    fill_m2: int = 0
    single_on_zero: int = 0
    shared_state: int = 0
    pair_wins: int = 0
    ties_idx1: int = 0
    sat_v2c: int = 0
    z_not_lowest: int = 0

    def add(self, other):
        for name in self.__dataclass_fields__:
            setattr(self, name, getattr(self, name) + getattr(other, name))


# =============================================================================
# Check node
# =============================================================================

@dataclass
class CheckResult:
    app: list           # per column (z', costs) of U_new
    c2v: list           # per column new C2V in the normal domain
    record: Record
    sat: bool
    changed: bool
    v2c8: list
    stats: Stats = dc_field(default_factory=Stats)


def min_two(values):
    idx1 = 0
    for p in range(1, len(values)):
        if values[p] < values[idx1]:
            idx1 = p
    idx2 = None
    for p in range(len(values)):
        if p != idx1 and (idx2 is None or values[p] < values[idx2]):
            idx2 = p
    return idx1, idx2


def check_node(q, columns, app, c2v_old, nc, offset):
    """columns: ascending column numbers; app: per column (z', U costs) of the
    permuted APP; c2v_old: per column old C2V costs (normal domain)."""
    if nc not in (1, 2):
        raise ModelError(f"nc {nc}")
    if not 0 <= offset <= OFFSET_MAX:
        raise ModelError(f"offset {offset}")
    dc = len(columns)
    if dc < 2:
        raise ModelError("check with fewer than two columns")
    stats = Stats(checks=1)

    # V2C and delta domain
    v2c8 = []
    zps = []
    du = []
    for p in range(dc):
        _, u = app[p]
        diff = [u[a] - c2v_old[p][a] for a in range(q)]
        low = min(diff)
        if max(diff) - low > COST_MAX:
            stats.sat_v2c += 1
        v8 = [min(d - low, COST_MAX) for d in diff]
        z = v8.index(0)
        v2c8.append(v8)
        zps.append(z)
        du.append([0] + [min(v8[z ^ e], C2V_MAX) for e in range(1, q)])
    beta = 0
    for z in zps:
        beta ^= z

    # Two minima per delta row
    m1 = [0] * q
    m2 = [0] * q
    i1 = [0] * q
    i2 = [0] * q
    for e in range(1, q):
        a, b = min_two([du[p][e] for p in range(dc)])
        i1[e], i2[e] = a, b
        m1[e], m2[e] = du[a][e], du[b][e]
        if m1[e] == m2[e]:
            stats.ties_idx1 += 1

    # Extra column, candidates in the specified order
    best_sum = [0] * q
    best_dev = [None] * q
    for e in range(1, q):
        best_sum[e] = m1[e]
        best_dev[e] = [(i1[e], e)]
        if nc == 2:
            for a in range(1, q):
                b = a ^ e
                if b <= a:
                    continue
                if i1[a] != i1[b]:
                    cands = [(m1[a] + m1[b], [(i1[a], a), (i1[b], b)])]
                else:
                    cands = [(m1[a] + m2[b], [(i1[a], a), (i2[b], b)]),
                             (m2[a] + m1[b], [(i2[a], a), (i1[b], b)])]
                for total, devs in cands:
                    if total < best_sum[e]:
                        best_sum[e] = total
                        best_dev[e] = devs
        if len(best_dev[e]) == 2:
            stats.pair_wins += 1
    dw = [0] + [min(best_sum[e], C2V_MAX) for e in range(1, q)]

    rows = []
    for e in range(1, q):
        rows.append(Row(w=dw[e], devs=[(columns[p], d) for p, d in best_dev[e]],
                        m1=m1[e], m2=m2[e], idx1=columns[i1[e]], idx2=columns[i2[e]],
                        sum_full=best_sum[e]))
    record = Record(q=q, rows=rows, zp={columns[p]: zps[p] for p in range(dc)}, beta=beta)

    # Equation (11) with the initial value, then the fill
    dv = [[UNSET] * q for _ in range(dc)]
    writes = [[0] * q for _ in range(dc)]
    for p in range(dc):
        dv[p][0] = 0
    for e in range(1, q):
        dev_at = {p: d for p, d in best_dev[e]}
        for p in range(dc):
            if p not in dev_at:
                dv[p][e] = min(dv[p][e], dw[e])
                continue
            d = dev_at[p]
            target = d ^ e
            if target == 0:
                stats.single_on_zero += 1
                continue
            dv[p][target] = min(dv[p][target], best_sum[e] - du[p][d])
            writes[p][target] += 1
    for p in range(dc):
        for e in range(1, q):
            if writes[p][e] > 1:
                stats.shared_state += 1
            if dv[p][e] == UNSET:
                if i1[e] != p:
                    dv[p][e] = m1[e]
                    stats.fill_m1 += 1
                else:
                    dv[p][e] = m2[e]
                    stats.fill_m2 += 1

    # Select form must agree entry by entry
    for p in range(dc):
        for e in range(1, q):
            chosen = select(rows[e - 1], columns[p])
            stats.entries_compared += 1
            if chosen != dv[p][e]:
                raise ModelError(f"equation (11) gives {dv[p][e]}, select gives {chosen} "
                                 f"at column {columns[p]} row {e}")
    stats.select_agree += 1

    # Offset, normal domain, APP update
    c2v_new = []
    app_new = []
    sat_acc = 0
    changed = False
    for p in range(dc):
        dvo = [0] + [clamp_offset(dv[p][e], offset) for e in range(1, q)]
        r = to_normal(q, dvo, beta, zps[p])
        c2v_new.append(r)
        u_new = normalize([v2c8[p][a] + r[a] for a in range(q)])
        z_new = u_new.index(0)
        app_new.append((z_new, u_new))
        z_read = app[p][0]
        sat_acc ^= z_read
        if z_new != z_read:
            changed = True
        if regen(record, columns[p], offset) != r:
            raise ModelError(f"regenerated C2V differs at column {columns[p]}")

    return CheckResult(app=app_new, c2v=c2v_new, record=record, sat=(sat_acc == 0),
                       changed=changed, v2c8=v2c8, stats=stats)
