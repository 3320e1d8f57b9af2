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
from model.decoder import ET_EVENTS, RULE_NAMES, EtRules, decode  # noqa: E402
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

# Every case runs without rules and with each set. The sets are picked so that
# each rule fires and each precedence case occurs across the cases.
RULE_SETS = [
    EtRules(stall=1, frozen=2),
    EtRules(stall=2, frozen=1, threshold_iter=2, threshold_count=0),
    EtRules(frozen=2, threshold_iter=1, threshold_count=3),
    EtRules(stall=3, frozen=2, threshold_iter=4, threshold_count=1),
]

# Outcomes that must occur with rules on, besides each rule firing
NEEDED = ("rule after a change, check pass ok", "rule without a change", "stall over threshold",
          "stall over frozen", "threshold over frozen") + ET_EVENTS


def load(name):
    if name == "gf32_z8":
        code, _ = build_staircase(32, 8, 6, 2, 7)
        return code
    return Code.load(os.path.join(CODE_DIR, name + ".txt"))


def status(ok, rule):
    return "ok" if ok else RULE_NAMES[rule] if rule else "fail"


def outcome(want, rules):
    """Outcome names of one model result, for the summary and the coverage."""
    names = set(want.events)
    if want.rule:
        names.add(f"{RULE_NAMES[want.rule]} {'ok' if want.ok else 'stop'}")
        held = rules.conditions(want.unsat, [changed for _, changed in want.history])
        names.update(f"{RULE_NAMES[held[0]]} over {RULE_NAMES[other]}" for other in held[1:])
        if not want.check_pass:
            names.add("rule without a change")
        elif want.ok:
            names.add("rule after a change, check pass ok")
    else:
        stop = "early" if want.early else "check pass" if want.check_pass else "cap"
        names.add(f"{stop} {'ok' if want.ok else 'fail'}")
    return names


def run_case(case, frames, seed, rule_sets):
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
    for number in range(frames):
        word = [int(x) for x in words[number]]
        if number < 4 and code.encode(word[:code.km]) != word:
            print(f"FAIL {name}: batch encoder differs from the model on word {number}")
            mismatches += 1
        received.append(make_frame(code, word, e, k0, s, p, snr, rng))

    outcomes = {}
    for rules in rule_sets:
        expected = [decode(code, recover(code, frame, k0, s, p), nc, cap, et_off, offset,
                           rules=rules) for frame in received]
        app, decisions = batch.recover(code, np.array(received), k0, s, p, fmt)
        result = batch.decode(layout, app, decisions, nc, cap, fmt, et_off, rules)
        for number, want in enumerate(expected):
            got_status = status(bool(result.ok[number]), int(result.rule[number]))
            want_status = status(want.ok, want.rule)
            got = (got_status, int(result.iters[number]), int(result.u_last[number]),
                   list(map(int, result.decisions[number])))
            if got != (want_status, want.iters, want.u_last, want.decisions):
                mismatches += 1
                if mismatches <= 3:
                    print(f"FAIL {name} rules {rules}: frame {number} status "
                          f"{got_status}/{want_status} iters {got[1]}/{want.iters} "
                          f"u_last {got[2]}/{want.u_last}")
            for kind in outcome(want, rules):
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
    seen = {}
    for number, case in enumerate(CASES):
        frames = args.big_frames if case[0].endswith(("n3888", "n928")) else args.frames
        start = time.time()
        for label, rule_sets in (("no rules", [EtRules()]), ("rules", RULE_SETS)):
            mismatches, outcomes = run_case(case, frames, args.seed + number, rule_sets)
            failures += mismatches
            total += frames * len(rule_sets)
            summary = ", ".join(f"{kind} {count}" for kind, count in sorted(outcomes.items()))
            print(f"{case[0]:12s} nc {case[2]} offset {case[4]} {label}: "
                  f"{frames * len(rule_sets)} decodes, {mismatches} mismatches ({summary})")
            if label == "rules":
                for kind, count in outcomes.items():
                    seen[kind] = seen.get(kind, 0) + count
        print(f"{'':12s} {time.time() - start:.1f} s")

    # Coverage of the rules
    missing = [kind for kind in NEEDED if kind not in seen]
    missing += [name for rule, name in RULE_NAMES.items()
                if rule and not any(kind.startswith(name + " ") for kind in seen)]
    for kind in missing:
        print(f"FAIL rules: {kind} never occurred")
    print("rule outcomes: " + ", ".join(f"{kind} {count}" for kind, count in sorted(seen.items())))
    failures += len(missing)
    print(f"{'PASS' if failures == 0 else 'FAIL'} batch decoder: {total} decodes, "
          f"{failures} mismatches or missing outcomes")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
