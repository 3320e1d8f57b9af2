# =============================================================================
# run.py : frame error rate of the fixed and floating decoders
# =============================================================================

import argparse
import json
import os
import sys
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, ".."))

from fer import batch  # noqa: E402
from model.channel import COST_SCALE, constellation  # noqa: E402
from model.checknode import COST_MAX  # noqa: E402
from model.code import Code  # noqa: E402
from model.decoder import NO_RULES, EtRules  # noqa: E402

CODE_DIR = os.path.join(HERE, "..", "tests", "cases", "codes")

# =============================================================================
# Team codes and decoder settings
# =============================================================================

#   key      file          S    nc  fixed offset  float offset (nats)
CODES = {
    "gf4":  ("gf4_n3888",  0,   2,  3,            1.0),
    "gf32": ("gf32_n928",  91,  2,  5,            1.25),
}
CAP = 10

# Rule runs of the fixed decoder beside the syndrome stop alone. T is a third
# of the 432 GF(4) checks and half of the 128 GF(32) checks.
RULE_RUNS = {
    "gf4":  {"none": NO_RULES, "stall": EtRules(stall=2),
             "threshold": EtRules(threshold_iter=3, threshold_count=144),
             "frozen": EtRules(frozen=2)},
    "gf32": {"none": NO_RULES, "stall": EtRules(stall=2),
             "threshold": EtRules(threshold_iter=3, threshold_count=64),
             "frozen": EtRules(frozen=2)},
}


# =============================================================================
# Channel
# =============================================================================

def channel(q, symbols, es_n0_db, rng, scale):
    """Real costs in nats and quantized costs for (B, L) symbols."""
    points = constellation(q)
    n0 = 10.0 ** (-es_n0_db / 10.0)
    sent = points[symbols]
    received = sent + rng.normal(scale=np.sqrt(n0 / 2.0), size=sent.shape)
    costs = np.zeros(symbols.shape + (q,))
    for dim in range(points.shape[1]):
        costs += (received[..., dim, None] - points[None, None, :, dim]) ** 2
    costs /= n0
    costs -= costs.min(axis=2, keepdims=True)
    quantized = np.minimum(np.rint(costs * scale), COST_MAX).astype(np.int32)
    return costs, quantized


# =============================================================================
# One chunk of frames
# =============================================================================

def run_chunk(task):
    key, es_n0_db, seed, point, chunk, frames, settings = task
    name, s, nc, _, _ = CODES[key]
    code = Code.load(os.path.join(CODE_DIR, name + ".txt"))
    layout = batch.Layout(code)
    rng = np.random.default_rng([seed, point, chunk])
    k = code.km - s

    info = rng.integers(0, code.q, size=(frames, code.km))
    info[:, k:] = 0
    words = batch.encode(code, info)
    positions = np.array([n for n in range(code.n) if not k <= n < code.km])
    real, quantized = channel(code.q, words[:, positions], es_n0_db, rng, settings["scale"])

    fixed = batch.fixed_format(settings["fixed_offset"])
    if settings["rules"]:
        runs = [(label, fixed, quantized, rules) for label, rules in RULE_RUNS[key].items()]
    else:
        runs = [("fixed", fixed, quantized, NO_RULES),
                ("float", batch.float_format(settings["float_offset"]), real, NO_RULES)]

    counts = {}
    plain_wrong = None
    for label, fmt, frame, rules in runs:
        app, decisions = batch.recover(code, frame, 0, s, 0, fmt)
        result = batch.decode(layout, app, decisions, nc, CAP, fmt, rules=rules)
        wrong = (result.decisions[:, :k] != info[:, :k]).any(axis=1)
        plain_wrong = wrong if plain_wrong is None else plain_wrong
        counts[label] = {"errors": int(wrong.sum()),
                         "undetected": int((wrong & result.ok).sum()),
                         "iters": int(result.iters.sum()),
                         "failed": int((~result.ok).sum()),
                         "failed_iters": int(result.iters[~result.ok].sum()),
                         "rule_stops": int((result.rule != 0).sum()),
                         "lost": int((wrong & ~plain_wrong).sum())}
    return key, es_n0_db, frames, counts


# =============================================================================
# Sweep
# =============================================================================

def es_n0_at(points, label, target):
    """Es/N0 where log FER crosses the target, by linear interpolation."""
    table = sorted((snr, value[label]["errors"] / value["frames"]) for snr, value in points.items())
    for (snr_a, fer_a), (snr_b, fer_b) in zip(table, table[1:]):
        if fer_a >= target > fer_b and fer_b > 0:
            slope = (np.log10(fer_b) - np.log10(fer_a)) / (snr_b - snr_a)
            return snr_a + (np.log10(target) - np.log10(fer_a)) / slope
    return None


def main():
    parser = argparse.ArgumentParser(description="fixed against floating frame error rate")
    parser.add_argument("--code", choices=sorted(CODES), required=True)
    parser.add_argument("--snr", type=float, nargs="+", required=True, help="Es/N0 in dB")
    parser.add_argument("--frames", type=int, nargs="+", default=[10000],
                        help="most frames per point, one for all points or one each")
    parser.add_argument("--errors", type=int, default=100,
                        help="frame errors of each decoder that end a point")
    parser.add_argument("--chunk", type=int, default=250)
    parser.add_argument("--workers", type=int, default=6)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scale", type=float, default=COST_SCALE, help="cost units per nat")
    parser.add_argument("--fixed-offset", type=int)
    parser.add_argument("--float-offset", type=float)
    parser.add_argument("--rules", action="store_true",
                        help="fixed decoder with each rule, every point run to --frames")
    parser.add_argument("--out", help="JSON file of the counts")
    args = parser.parse_args()

    _, _, nc, fixed_offset, float_offset = CODES[args.code]
    settings = {
        "scale": args.scale,
        "fixed_offset": fixed_offset if args.fixed_offset is None else args.fixed_offset,
        "float_offset": float_offset if args.float_offset is None else args.float_offset,
        "rules": args.rules,
    }
    if args.rules:
        settings["rule_sets"] = {label: str(rules) for label, rules in RULE_RUNS[args.code].items()}
    if len(args.frames) not in (1, len(args.snr)):
        parser.error("--frames takes one count or one per point")
    limits = args.frames * len(args.snr) if len(args.frames) == 1 else args.frames
    points = {}
    begin = time.time()
    with ProcessPoolExecutor(max_workers=args.workers) as pool:
        for point, (snr, limit) in enumerate(zip(args.snr, limits)):
            entry = {"frames": 0}
            points[snr] = entry
            chunk = 0

            # A point stops after the first chunk that gives every decoder
            # enough frame errors, or never in the rule runs. Chunks past it
            # are dropped, so the counts do not depend on the number of workers.
            done = False
            while not done and entry["frames"] < limit:
                wave = []
                planned = entry["frames"]
                for _ in range(args.workers):
                    size = min(args.chunk, limit - planned)
                    if size <= 0:
                        break
                    wave.append((args.code, snr, args.seed, point, chunk, size, settings))
                    planned += size
                    chunk += 1
                for _, _, frames, counts in pool.map(run_chunk, wave):
                    if done:
                        break
                    entry["frames"] += frames
                    for label, values in counts.items():
                        for name, value in values.items():
                            entry.setdefault(label, {})
                            entry[label][name] = entry[label].get(name, 0) + value
                    least = min(entry[label]["errors"] for label in counts)
                    done = not args.rules and least >= args.errors
            errors = ", ".join(f"{label} {entry[label]['errors']}" for label in counts)
            print(f"Es/N0 {snr} dB: {entry['frames']} frames, errors {errors}", flush=True)

    print(f"code {args.code} nc {nc} cap {CAP} scale {settings['scale']} "
          f"offset fixed {settings['fixed_offset']} float {settings['float_offset']} "
          f"seed {args.seed}, {time.time() - begin:.0f} s")
    if args.rules:
        print_rules(points)
    else:
        print_study(points)
    if args.out:
        with open(args.out, "w") as handle:
            json.dump({"code": args.code, "seed": args.seed, "settings": settings,
                       "points": points}, handle, indent=1)


def print_rules(points):
    print(f"{'Es/N0':>6s} {'frames':>7s} {'rule':>10s} {'errors':>7s} {'FER':>9s} "
          f"{'iters':>6s} {'failed':>7s} {'iters':>6s} {'stops':>6s} {'lost':>5s}")
    for snr in sorted(points):
        entry = points[snr]
        frames = entry["frames"]
        for label, value in entry.items():
            if label == "frames":
                continue
            failed = value["failed"]
            failed_mean = f"{value['failed_iters'] / failed:6.2f}" if failed else f"{'-':>6s}"
            print(f"{snr:6.2f} {frames:7d} {label:>10s} {value['errors']:7d} "
                  f"{value['errors'] / frames:9.2e} {value['iters'] / frames:6.2f} "
                  f"{failed:7d} {failed_mean} {value['rule_stops']:6d} {value['lost']:5d}")


def print_study(points):
    print(f"{'Es/N0':>6s} {'frames':>7s} {'fixed':>7s} {'FER':>9s} {'float':>7s} {'FER':>9s}")
    for snr in sorted(points):
        entry = points[snr]
        frames = entry["frames"]
        print(f"{snr:6.2f} {frames:7d} "
              f"{entry['fixed']['errors']:7d} {entry['fixed']['errors'] / frames:9.2e} "
              f"{entry['float']['errors']:7d} {entry['float']['errors'] / frames:9.2e}")
    at_fixed = es_n0_at(points, "fixed", 1e-2)
    at_float = es_n0_at(points, "float", 1e-2)
    if at_fixed is not None and at_float is not None:
        print(f"FER 1e-2 at Es/N0 fixed {at_fixed:.2f} dB, float {at_float:.2f} dB, "
              f"gap {at_fixed - at_float:.2f} dB")
    else:
        print("FER 1e-2 not bracketed by the points")


if __name__ == "__main__":
    main()
