#!/usr/bin/env python3
# =============================================================================
# cov_report.py : RTL coverage and test plan cover points
# =============================================================================

import argparse
import glob
import os
import re
import sys
from collections import defaultdict

INFO_KEYS = {"TN", "SF", "DA", "BRDA", "BRF", "BRH", "LF", "LH", "FN", "FNDA", "FNF", "FNH"}


class ReportError(Exception):
    pass


# =============================================================================
# Inputs
# =============================================================================

def read_info(path):
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    if not os.path.isfile(path) or os.path.getsize(path) == 0:
        raise ReportError(f"coverage file {path} is missing or empty")
    current = None
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            raw = raw.strip()
            if not raw or raw == "end_of_record":
                continue
            key, _, value = raw.partition(":")
            if key not in INFO_KEYS:
                raise ReportError(f"{path} line {number} not understood: {raw}")
            try:
                if key == "SF":
                    current = rtl_name(value)
                elif current and key == "DA":
                    line, hits = value.split(",")[:2]
                    lines[current][int(line)] = max(lines[current].get(int(line), 0), int(hits))
                elif current and key == "BRDA":
                    line, block, branch, hits = value.split(",")
                    point = (int(line), block, branch)
                    count = 0 if hits == "-" else int(hits)
                    branches[current][point] = max(branches[current].get(point, 0), count)
            except ValueError as error:
                raise ReportError(f"{path} line {number} not understood: {raw}") from error
    if not lines:
        raise ReportError(f"{path} holds no line of rtl/")
    return lines, branches


def rtl_name(path):
    # Source files of the design only, by their name under rtl/
    match = re.search(r"(?:^|/)rtl/([^/]+)$", path)
    return match.group(1) if match else None


def read_exclusions(path):
    # FILE or FILE:LINE or FILE:FIRST-LAST, a tab and the reason
    rules = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            raw = raw.rstrip("\n")
            if not raw.strip() or raw.startswith("#"):
                continue
            where, _, reason = raw.partition("\t")
            match = re.fullmatch(r"([\w.]+)(?::(\d+)(?:-(\d+))?)?", where.strip())
            if not match or not reason.strip():
                raise ReportError(f"{path} line {number} not understood: {raw}")
            name, first, last = match.groups()
            first = int(first) if first else 1
            last = int(last) if last else (first if match.group(2) else 10**9)
            rules.append((name, first, last, reason.strip()))
    return rules


def read_known(path):
    known = {}
    with open(path) as handle:
        for raw in handle:
            if raw.startswith("cover:") and "\t" in raw:
                name, reason = raw[len("cover:"):].rstrip("\n").split("\t", 1)
                known[name] = reason
    return known


def read_covers(folders):
    hits = {}
    for folder in folders:
        logs = sorted(glob.glob(os.path.join(folder, "*.log")))
        if not logs:
            raise ReportError(f"no test log in {folder}")
        for log in logs:
            with open(log, errors="replace") as handle:
                for raw in handle:
                    if raw.startswith("COVER "):
                        fields = raw.split()
                        if len(fields) != 3 or not fields[2].isdigit():
                            raise ReportError(f"{log}: cover line not understood: {raw.strip()}")
                        cases = hits.setdefault(fields[1], 0)
                        hits[fields[1]] = cases + (int(fields[2]) > 0)
    if not hits:
        raise ReportError("no COVER line in any test log")
    return hits


# =============================================================================
# Report
# =============================================================================

def excluded(rules, name, line):
    return any(rule[0] == name and rule[1] <= line <= rule[2] for rule in rules)


def report(args):
    lines, branches = read_info(args.info)
    rules = read_exclusions(args.exclusions)
    known = read_known(args.known)
    covers = read_covers(args.logs)
    passed = failed = known_failed = 0

    total = {"line": [0, 0], "branch": [0, 0]}
    dropped = {"line": 0, "branch": 0}
    for name in sorted(set(lines) | set(branches)):
        kept_lines = {k: v for k, v in lines[name].items() if not excluded(rules, name, k)}
        kept_branches = {k: v for k, v in branches[name].items()
                         if not excluded(rules, name, k[0])}
        dropped["line"] += len(lines[name]) - len(kept_lines)
        dropped["branch"] += len(branches[name]) - len(kept_branches)
        line_hit = sum(1 for hits in kept_lines.values() if hits)
        branch_hit = sum(1 for hits in kept_branches.values() if hits)
        total["line"][0] += line_hit
        total["line"][1] += len(kept_lines)
        total["branch"][0] += branch_hit
        total["branch"][1] += len(kept_branches)
        print(f"{name:24s} lines {line_hit:5d}/{len(kept_lines):5d}"
              f"  branches {branch_hit:5d}/{len(kept_branches):5d}")

    print(f"exclusions: {len(rules)}, taking out {dropped['line']} lines "
          f"and {dropped['branch']} branches")
    for name, first, last, reason in rules:
        where = name if last == 10**9 else f"{name}:{first}" + (f"-{last}" if last != first else "")
        print(f"  EXCLUDED {where}: {reason}")

    for kind, (hit, count) in total.items():
        share = 100.0 * hit / count if count else 0.0
        ok = count > 0 and share >= args.goal
        passed += ok
        failed += not ok
        print(f"{'PASS' if ok else 'FAIL'} {kind} coverage {share:.1f}% ({hit}/{count}), "
              f"goal {args.goal:.0f}%")

    for name, cases in covers.items():
        if cases:
            print(f"PASS cover {name}: hit in {cases} cases")
            passed += 1
        elif name in known:
            print(f"KNOWN-FAIL cover {name}: {known[name]}")
            known_failed += 1
        else:
            print(f"FAIL cover {name}: not hit")
            failed += 1
    print(f"{known_failed} known failures")
    print(f"coverage: {passed} passed, {failed} failed")
    return failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--info", required=True)
    parser.add_argument("--goal", type=float, required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--logs", action="append", required=True)
    args = parser.parse_args()
    try:
        failed = report(args)
    except (OSError, ReportError) as error:
        print(f"FAIL coverage report: {error}")
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
