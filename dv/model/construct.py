# =============================================================================
# construct.py : staircase code construction with girth and cycle checks
# =============================================================================

import itertools
import random

from .code import Code
from .gf import field


def staircase_pattern(nb, mb):
    """Dense information part and a block staircase parity part."""
    info = nb - mb
    present = set()
    for row in range(mb):
        for col in range(info):
            present.add((row, col))
        present.add((row, info + row))
        if row > 0:
            present.add((row, info + row - 1))
    return present


# =============================================================================
# Girth: no 4-cycle in the lifted graph
# =============================================================================

def four_cycles(code):
    """Block 4-cycles whose shift sum is zero mod Z, so they lift to 4-cycles."""
    found = []
    blocks = code.active_blocks()
    for l1, l2 in itertools.combinations(range(code.mb), 2):
        seen = {}
        for col in range(code.nb):
            if (l1, col) in blocks and (l2, col) in blocks:
                diff = (blocks[(l1, col)][0] - blocks[(l2, col)][0]) % code.z
                if diff in seen:
                    found.append((l1, l2, seen[diff], col))
                seen[diff] = col
    return found


def pick_shifts(present, z, mb, nb, rng, tries=2000):
    for _ in range(tries):
        shifts = {}
        ok = True
        for row in range(mb):
            used = {prev: set() for prev in range(row)}
            cols = [col for col in range(nb) if (row, col) in present]
            rng.shuffle(cols)
            for col in cols:
                prevs = [prev for prev in range(row) if (prev, col) in present]
                allowed = [s for s in range(z)
                           if all((shifts[(prev, col)] - s) % z not in used[prev] for prev in prevs)]
                if not allowed:
                    ok = False
                    break
                s = rng.choice(allowed)
                shifts[(row, col)] = s
                for prev in prevs:
                    used[prev].add((shifts[(prev, col)] - s) % z)
            if not ok:
                break
        if ok:
            return shifts
    raise RuntimeError("no shift assignment without 4-cycles found")


# =============================================================================
# GF condition on lifted 6-cycles
# =============================================================================

def six_cycles(code):
    """Block 6-cycles (three distinct rows and columns) whose shift sum is zero
    mod Z, so each lifts to Z cycles of length six. Returned as block lists."""
    blocks = code.active_blocks()
    cycles = {}
    for rows in itertools.permutations(range(code.mb), 3):
        l1, l2, l3 = rows
        for cols in itertools.permutations(range(code.nb), 3):
            j1, j2, j3 = cols
            path = [(l1, j1), (l1, j2), (l2, j2), (l2, j3), (l3, j3), (l3, j1)]
            if not all(b in blocks for b in path):
                continue
            total = sum((1 if i % 2 == 0 else -1) * blocks[b][0] for i, b in enumerate(path))
            if total % code.z:
                continue
            key = frozenset(path)
            if key not in cycles:
                cycles[key] = path
    return list(cycles.values())


def cycle_product_is_one(code, path):
    gf = field(code.q)
    total = 0
    for i, b in enumerate(path):
        log = gf.log[code.blocks[b][1]]
        total += log if i % 2 == 0 else -log
    return total % (code.q - 1) == 0


def bad_cycles(code, cycles):
    return [path for path in cycles if cycle_product_is_one(code, path)]


def repair_coefficients(code, cycles, rng, rounds=20000):
    """Walk on the coefficients of blocks in bad cycles until none is left."""
    through = {}
    for index, path in enumerate(cycles):
        for b in path:
            through.setdefault(b, []).append(index)
    bad = {i for i, path in enumerate(cycles) if cycle_product_is_one(code, path)}
    for _ in range(rounds):
        if not bad:
            return 0
        path = cycles[rng.choice(sorted(bad))]
        moves = []
        for block in path:
            shift, old = code.blocks[block]
            for coef in range(1, code.q):
                if coef == old:
                    continue
                code.blocks[block] = (shift, coef)
                broken = sum(cycle_product_is_one(code, cycles[i]) for i in through[block])
                moves.append((broken, rng.random(), block, coef))
            code.blocks[block] = (shift, old)
        if rng.random() < 0.2:
            _, _, block, coef = rng.choice(moves)
        else:
            _, _, block, coef = min(moves)
        code.blocks[block] = (code.blocks[block][0], coef)
        for i in through[block]:
            if cycle_product_is_one(code, cycles[i]):
                bad.add(i)
            else:
                bad.discard(i)
    return len(bad)


def build_staircase(q, z, nb, mb, seed):
    rng = random.Random(seed)
    present = staircase_pattern(nb, mb)
    shifts = pick_shifts(present, z, mb, nb, rng)
    code = Code(q, z, nb, mb)
    for block in sorted(present):
        code.blocks[block] = (shifts[block], rng.randrange(1, q))
    cycles = six_cycles(code)
    left = repair_coefficients(code, cycles, rng)
    return code, {"six_cycles": len(cycles), "six_cycles_product_one": left,
                  "four_cycles": len(four_cycles(code))}
