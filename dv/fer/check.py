# =============================================================================
# check.py : batch fixed-point decoder against the reference model
# =============================================================================

import argparse
import os
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, ".."))

from fer import batch  # noqa: E402
from model.channel import make_frame  # noqa: E402
from model.code import Code  # noqa: E402
from model.construct import build_staircase  # noqa: E402
from model.decoder import decode  # noqa: E402
from model.ratematch import recover  # noqa: E402

CODE_DIR = os.path.join(HERE, "..", "tests", "cases", "codes")

# Each code runs near its waterfall so that frames end in every way: early
# stop, cap with and without the check-only pass, failure.
#   name               Es/N0 dB   nc  cap  offset  S   P   E extra  k0  ET off
CASES = [
    ("gf4_z8_mb1",     4.0,       1,  6,   1,      0,  0,  0,       0,  False),
    ("gf4_z8_mb1",     3.0,       2,  5,   2,      3,  2,  9,       5,  False),
    ("gf4_z16_mb2",    4.5,       2,  8,   1,      5,  0,  -4,      3,  False),
    ("gf4_z16_mb2",    3.5,       1,  4,   0,      0,  6,  20,      0,  False),
    ("gf4_z16_mb2",    4.0,       2,  3,   1,      0,  0,  0,       0,  True),
    ("gf32_z8",        7.0,       2,  6,   1,      0,  0,  0,       0,  False),
    ("gf32_z8",        7.5,       1,  5,   3,      4,  1,  6,       2,  False),
    ("gf32_z8",        7.0,       2,  2,   2,      0,  0,  0,       0,  True),
    ("gf4_n3888",      6.0,       2,  4,   1,      0,  0,  0,       0,  False),
    ("gf32_n928",     10.5,       2,  3,   2,      91, 0,  0,       0,  False),
]


def load(name):
    if name == "gf32_z8":
        code, _ = build_staircase(32, 8, 6, 2, 7)
        return code
    return Code.load(os.path.join(CODE_DIR, name + ".txt"))


def run_case(case, frames, seed):
    name, snr, nc, cap, offset, s, p, extra, k0, et_off = case
    code = load(name)
    rng = np.random.default_rng(seed)
    layout = batch.Layout(code)
    fmt = batch.fixed_format(offset)
    e = code.n - s - p + extra

    info = rng.integers(0, code.q, size=(frames, code.km))
    info[:, code.km - s:] = 0
    words = batch.encode(code, info)
    mismatches = 0
    received = []
    expected = []
    for number in range(frames):
        word = [int(x) for x in words[number]]
        if number < 4 and code.encode(word[:code.km]) != word:
            print(f"FAIL {name}: batch encoder differs from the model on word {number}")
            mismatches += 1
        frame = make_frame(code, word, e, k0, s, p, snr, rng)
        received.append(frame)
        app = recover(code, frame, k0, s, p)
        expected.append(decode(code, app, nc, cap, et_off, offset))

    app, decisions = batch.recover(code, np.array(received), k0, s, p, fmt)
    result = batch.decode(layout, app, decisions, nc, cap, fmt, et_off)
    outcomes = {}
    for number, want in enumerate(expected):
        got = (list(map(int, result.decisions[number])), int(result.iters[number]),
               bool(result.ok[number]))
        if got != (want.decisions, want.iters, want.ok):
            mismatches += 1
            if mismatches <= 3:
                print(f"FAIL {name}: frame {number} iters {got[1]}/{want.iters} "
                      f"ok {got[2]}/{want.ok}")
        kind = ("early" if want.early else "check pass" if want.check_pass else "cap",
                want.ok)
        outcomes[kind] = outcomes.get(kind, 0) + 1
    return mismatches, outcomes


def main():
    parser = argparse.ArgumentParser(description="batch decoder against the model")
    parser.add_argument("--frames", type=int, default=40)
    parser.add_argument("--big-frames", type=int, default=6)
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()
    failures = 0
    total = 0
    for number, case in enumerate(CASES):
        frames = args.big_frames if case[0].endswith(("n3888", "n928")) else args.frames
        start = time.time()
        mismatches, outcomes = run_case(case, frames, args.seed + number)
        failures += mismatches
        total += frames
        summary = ", ".join(f"{kind} {'ok' if ok else 'fail'} {count}"
                            for (kind, ok), count in sorted(outcomes.items()))
        print(f"{case[0]:12s} nc {case[2]} offset {case[4]}: {frames} frames, "
              f"{mismatches} mismatches ({summary}) {time.time() - start:.1f} s")
    print(f"{'PASS' if failures == 0 else 'FAIL'} batch decoder: {total} frames, "
          f"{failures} mismatches")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
