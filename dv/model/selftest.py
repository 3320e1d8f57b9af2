# =============================================================================
# selftest.py : model self-checks on the team codes
# =============================================================================

import argparse
import os
import random
import time

import numpy as np

from .block import Descriptor, run_job
from .channel import make_frame
from .checknode import Stats, check_node, normalize
from .code import Code
from .decoder import RULE_FROZEN, RULE_STALL, RULE_THRESHOLD, EtRules, decode
from .ratematch import recover

CODE_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases", "codes")


def main():
    parser = argparse.ArgumentParser(description="model self-checks")
    parser.add_argument("--codes", default=CODE_DIR)
    parser.add_argument("--words", type=int, default=3)
    args = parser.parse_args()
    rng = random.Random(1)
    nrng = np.random.default_rng(1)
    total = Stats()
    failures = 0
    galois_checks = 0
    for name in sorted(os.listdir(args.codes)):
        code = Code.load(os.path.join(args.codes, name))
        assert code.refusal() is None
        for trial in range(args.words):
            s = code.km // 10 if trial else 0
            info = [rng.randrange(code.q) for _ in range(code.km - s)] + [0] * s
            word = code.encode(info)
            galois_checks += 1
            if not code.galois_check(word) or not code.syndrome_ok(word):
                print(f"FAIL {name}: encoded word fails H")
                failures += 1
            desc = Descriptor(tag=trial, slot=0, seq=0, code=0, e=code.n - s, s=s,
                              nc=1 + trial % 2, cap=8)
            snr = None if trial == 0 else (8.0 if code.q == 4 else 13.0)
            frame = make_frame(code, word, desc.e, desc.k0, desc.s, desc.p, snr, nrng)
            start = time.time()
            res = run_job(desc, code, True, frame, offset=1)
            total.add(res.decode.stats)
            galois_checks += int(res.decode.ok)
            right = res.decisions == word[:code.km - s]
            print(f"{name} word {trial}: status {res.completion.status} iters "
                  f"{res.completion.iters} correct {right} {time.time() - start:.1f} s")
            if res.decode.ok and not right:
                print(f"note {name}: converged to another codeword")
            if trial == 0 and (res.completion.iters != 1 or not right):
                failures += 1
                print(f"FAIL {name}: noiseless word not decoded in one iteration")
    print(f"checks {total.checks}, equation (11) and select agree on {total.select_agree} "
          f"checks ({total.entries_compared} entries), fills m1 {total.fill_m1} m2 "
          f"{total.fill_m2}, single deviation on entry zero {total.single_on_zero}, shared "
          f"states {total.shared_state}, pair wins {total.pair_wins}")
    print(f"stored hard decision not the lowest zero-cost index (ties with h != 1): "
          f"{total.z_not_lowest}")

    # GF(32) check node on random inputs
    gf32 = Stats()
    for _ in range(300):
        dc = rng.randrange(2, 28)
        columns = sorted(rng.sample(range(32), dc))
        app = []
        for _ in columns:
            costs = [rng.choice([0, rng.randrange(40), rng.randrange(256)]) for _ in range(32)]
            costs = normalize(costs)
            app.append((costs.index(0), costs))
        old = [[rng.randrange(64) for _ in range(32)] for _ in columns]
        gf32.add(check_node(32, columns, app, old, rng.choice([1, 2]), rng.randrange(8)).stats)
    print(f"GF(32) random checks {gf32.checks}: equation (11) and select agree on "
          f"{gf32.select_agree}, shared states {gf32.shared_state}, pair wins {gf32.pair_wins}")
    if gf32.select_agree != gf32.checks:
        failures += 1
    failures += rule_examples()
    failures += rule_forms(nrng)
    print(f"galois checks {galois_checks}")
    print(f"{failures} failed")
    return 1 if failures else 0


# =============================================================================
# Early-termination rules
# =============================================================================

# U and C sequences with the rules that hold at their last iteration, worked
# by hand from the rule table of the specification
RULE_EXAMPLES = [
    (EtRules(stall=1), [50, 50], [1, 1], [RULE_STALL]),
    (EtRules(stall=1), [50, 49], [1, 1], []),
    (EtRules(stall=2), [50, 40, 45], [1, 1, 1], []),
    (EtRules(stall=2), [50, 40, 45, 41], [1, 1, 1, 1], [RULE_STALL]),
    (EtRules(stall=2), [50, 40, 45, 39], [1, 1, 1, 1], []),
    (EtRules(stall=3), [7, 7, 7], [1, 1, 1], []),
    (EtRules(threshold_iter=2, threshold_count=30), [50, 31], [1, 1], [RULE_THRESHOLD]),
    (EtRules(threshold_iter=2, threshold_count=31), [50, 31], [1, 1], []),
    (EtRules(threshold_iter=2), [50, 31, 31], [1, 1, 1], []),
    (EtRules(frozen=2), [9, 9], [1, 0], []),
    (EtRules(frozen=2), [9, 9, 9], [1, 0, 0], [RULE_FROZEN]),
    (EtRules(stall=1, frozen=1, threshold_iter=2), [9, 9], [0, 0],
     [RULE_STALL, RULE_THRESHOLD, RULE_FROZEN]),
]


def rule_examples():
    failures = 0
    for rules, unsat, changed, held in RULE_EXAMPLES:
        if rules.conditions(unsat, changed) != held:
            print(f"FAIL rules {rules} on U {unsat} C {changed}: expected {held}")
            failures += 1
        if EtRules.from_word(rules.word()) != rules:
            print(f"FAIL rules {rules}: ET_SET word {rules.word():08X} does not read back")
            failures += 1
    print(f"rule examples {len(RULE_EXAMPLES)}, {failures} failed")
    return failures


def rule_forms(nrng):
    """Both forms of decode give the same U sequence, rule and decisions."""
    failures = 0
    code = Code.load(os.path.join(CODE_DIR, "gf4_z16_mb2.txt"))
    for trial in range(6):
        word = code.encode([0] * code.km)
        frame = make_frame(code, word, code.n, 0, 0, 0, 2.0, nrng)
        rules = EtRules(stall=1 + trial % 3, frozen=trial % 2, threshold_iter=trial)
        results = [decode(code, recover(code, frame, 0, 0, 0), 1, 12, False, 1, trace, rules)
                   for trace in (None, lambda *args: None)]
        seen = [(r.unsat, r.rule, r.iters, r.ok, r.decisions) for r in results]
        if seen[0] != seen[1]:
            print(f"FAIL rule forms trial {trial}: {seen[0][:4]} against {seen[1][:4]}")
            failures += 1
    print(f"rule forms 6, {failures} failed")
    return failures


if __name__ == "__main__":
    raise SystemExit(main())
