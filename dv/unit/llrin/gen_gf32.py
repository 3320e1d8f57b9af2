#!/usr/bin/env python3
# =============================================================================
# gen_gf32.py : GF(32) intake vectors from the rate recovery model
# =============================================================================

import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model.code import Code  # noqa: E402
from model.ratematch import buffer_length, recover  # noqa: E402

Q = 32


def stored(sym):
    z, costs = sym
    return [z] + [costs[z ^ e] for e in range(1, Q)]


def hexvec(values):
    return "".join(f"{v:02x}" for v in reversed(values))


def random_vector(rng, style):
    if style == "large":
        return [rng.randint(150, 255) for _ in range(Q)]
    if style == "flat":
        base = rng.randint(0, 255)
        return [base] * Q
    return [rng.randint(0, 255) for _ in range(Q)]


def pick_frame(rng, case):
    while True:
        z = 8 * rng.randint(1, 4)
        nb = rng.randint(2, 32)
        if nb * z <= 1024:
            break
    mb = rng.randint(1, min(6, nb - 1))
    code = Code(q=Q, z=z, nb=nb, mb=mb)
    km, n = code.km, code.n
    if case == "team":
        code = Code(q=Q, z=32, nb=29, mb=4)
        km, n = code.km, code.n
        s, p = 91, 0
    elif case == "short":
        s, p = rng.randint(km // 2, km - 1), 0
    elif case == "punct":
        s = 0
        p = rng.randint(km // 2, km)
    else:
        s = rng.randint(0, km - 1) if rng.random() < 0.5 else 0
        p = rng.randint(0, km - s) if rng.random() < 0.5 else 0
    length = buffer_length(code, s, p)
    k0 = rng.randint(0, length - 1) if rng.random() < 0.7 else 0
    if case == "repeat":
        e = rng.randint(length + 1, min(3 * length + 5, 16384))
    elif rng.random() < 0.4:
        e = rng.randint(length + 1, min(2 * length + 5, 16384))
    else:
        e = rng.randint(1, length)
    return code, s, p, k0, e


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--frames", type=int, default=40)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    cases = ["team", "repeat", "short", "punct"] + ["mixed"] * max(0, args.frames - 4)
    lines = [f"{len(cases)}"]
    for case in cases:
        code, s, p, k0, e = pick_frame(rng, case)
        style = "large" if case == "repeat" else rng.choice(["large", "random", "flat"])
        frame = [random_vector(rng, style) for _ in range(e)]
        app = recover(code, frame, k0, s, p)
        lines.append(f"{code.z} {code.nb} {code.mb} {s} {p} {k0} {e}")
        lines += [hexvec(v) for v in frame]
        lines += [hexvec(stored(sym)) for sym in app]
    Path(args.out).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
