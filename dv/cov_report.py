#!/usr/bin/env python3
# =============================================================================
# coverage.py : line and branch coverage of rtl/ from an lcov info file
# =============================================================================
"""Prints per-file and total line and branch coverage of the RTL and exits 1
when a total is below the goal."""

import sys
from collections import defaultdict


def main():
    info, goal = sys.argv[1], float(sys.argv[2])
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    current = None
    with open(info) as handle:
        for raw in handle:
            raw = raw.strip()
            if raw.startswith("SF:"):
                current = raw[3:] if "/rtl/" in raw or raw[3:].startswith("rtl/") else None
            elif current and raw.startswith("DA:"):
                number, hits = raw[3:].split(",")[:2]
                lines[current][number] = max(lines[current].get(number, 0), int(hits))
            elif current and raw.startswith("BRDA:"):
                number, block, branch, hits = raw[5:].split(",")
                key = (number, block, branch)
                count = 0 if hits == "-" else int(hits)
                branches[current][key] = max(branches[current].get(key, 0), count)
    total = {"line": [0, 0], "branch": [0, 0]}
    for name in sorted(set(lines) | set(branches)):
        line_hit = sum(1 for hits in lines[name].values() if hits)
        branch_hit = sum(1 for hits in branches[name].values() if hits)
        total["line"][0] += line_hit
        total["line"][1] += len(lines[name])
        total["branch"][0] += branch_hit
        total["branch"][1] += len(branches[name])
        print(f"{name.split('/')[-1]:24s} lines {line_hit:5d}/{len(lines[name]):5d}"
              f"  branches {branch_hit:5d}/{len(branches[name]):5d}")
    ok = True
    for kind, (hit, count) in total.items():
        share = 100.0 * hit / count if count else 0.0
        print(f"total {kind} coverage {share:.1f}% ({hit}/{count}), goal {goal:.0f}%")
        ok &= share >= goal
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
