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
    print(f"galois checks {galois_checks}")
    print(f"{failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    raise SystemExit(main())
