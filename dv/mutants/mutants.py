#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw, apply and run one-line RTL faults
# =============================================================================
"""Deliberate test bugs: each row of table.csv is one fault applied to a copy
of the tree, never to the product. A row is killed when its test fails."""

import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "table.csv"
FIELDS = ["id", "unit", "file", "class", "old", "new", "test"]

# Fixed operator list, tried in this order; the first that fits is used
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" + ", " - "),
    (" - ", " + "),
    (" < ", " > "),
    (" > ", " < "),
    (" >= ", " < "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("!", ""),
    ("~", ""),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|stall|busy|done|last|halt|full|empty|count|cnt|"
    r"pending|enable|_en\b|if \(|lock|timeout|iter|first|squash|grant|sel")

SKIP_FILES = {"erw_pkg.sv", "erw_ram_sp.sv", "erw_rf_1r1w.sv", "erw_rst_sync.sv"}

# Unit of each file and the make target that runs its own tests
UNIT_OF = [
    ("erw_cnu32", "cnu32"), ("erw_harq", "harq"), ("erw_enc", "enc"),
    ("erw_cnu", "cnu"), ("erw_c2v", "cnu"), ("erw_qmem", "qmem"),
    ("erw_app_array", "qmem"), ("erw_sched", "sched"), ("erw_csr", "csr"),
    ("erw_codetab", "csr"), ("erw_jobq", "jobq"), ("erw_llrin", "llrin"),
    ("erw_out", "llrin"), ("erw_top", "top"),
]


def unit_of(name):
    for prefix, unit in UNIT_OF:
        if name.startswith(prefix):
            return unit
    return "top"


def candidates(prefixes=()):
    rows = []
    for path in sorted((ROOT / "rtl").glob("*.sv")):
        if path.name in SKIP_FILES:
            continue
        if prefixes and not path.name.startswith(tuple(prefixes)):
            continue
        skip_depth = 0
        in_property = False
        macro_depth = 0
        for text in path.read_text().splitlines():
            code = text.split("//")[0]
            stripped = code.strip()
            # Assertions and simulation-only blocks are no logic to mutate
            # Invariant blocks feed assertions only
            if stripped.startswith("`ifndef SYNTHESIS") or (
                    stripped.startswith("`ifdef") and "INVARIANTS" in stripped):
                skip_depth = 1
                continue
            if skip_depth:
                if stripped.startswith(("`ifdef", "`ifndef")):
                    skip_depth += 1
                elif stripped.startswith("`endif"):
                    skip_depth -= 1
                continue
            if re.search(r"\b(assert|assume|cover)\b", code):
                in_property = ";" not in code
                continue
            if in_property:
                in_property = ";" not in code
                continue
            # An assertion macro can span lines until its parentheses close
            if macro_depth:
                macro_depth = max(0, macro_depth + code.count("(") - code.count(")"))
                continue
            if "`ERW_" in code:
                macro_depth = max(0, code.count("(") - code.count(")"))
                continue
            if stripped.startswith(("import", "localparam", "parameter")):
                continue
            for old, new in OPERATORS:
                if old in code:
                    cls = "control" if CONTROL_WORDS.search(code) else "data"
                    rows.append((path.name, text, cls, old, new))
                    break
    return rows


def shuffled(lines, count):
    # shuf with a fixed random source, so a draw can be repeated exactly
    source = ROOT / "build" / "mutants" / "random_source"
    source.parent.mkdir(parents=True, exist_ok=True)
    stream = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", "pass:erwin-ldpc", "-nosalt",
                             "-pbkdf2"], input=bytes(65536), capture_output=True, check=True).stdout
    source.write_bytes(stream)
    proc = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                          input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in proc.stdout.splitlines() if line]


def draw(args):
    rows = read_table()
    used = {(r["file"], r["old"]) for r in rows}
    prefixes = args.files.split(",") if args.files else ()
    pool = [c for c in candidates(prefixes) if (c[0], c[1]) not in used]
    keyed = {f"{i}": c for i, c in enumerate(pool)}
    picked = []
    for cls in ("control", "data"):
        keys = [k for k, c in keyed.items() if c[2] == cls]
        picked += shuffled(keys, args.count // 2)
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    for key in picked:
        name, text, cls, old, new = keyed[key]
        unit = unit_of(name)
        rows.append({"id": str(next_id), "unit": unit, "file": name, "class": cls,
                     "old": text, "new": text.replace(old, new, 1), "test": f"mutant-{unit}"})
        next_id += 1
    write_table(rows)
    print(f"{len(picked)} rows added, {len(rows)} in the table")


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(handle))


def write_table(rows):
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)


def mutate(text, row):
    # The first line that equals the row's old text exactly, or None
    lines = text.splitlines(keepends=True)
    hits = [i for i, line in enumerate(lines) if line.rstrip("\n") == row["old"]]
    if not hits:
        return None
    lines[hits[0]] = row["new"] + "\n"
    return "".join(lines)


def duplicates(rows):
    # A row that applies the same fault to the same line as an earlier row
    # stays in the table but is run and counted once, under the earlier id
    first = {}
    same = {}
    for row in rows:
        key = (row["file"], row["old"], row["new"])
        if key in first:
            same[row["id"]] = first[key]
        else:
            first[key] = row["id"]
    return same


def run(args):
    table = read_table()
    same = duplicates(table)
    rows = [r for r in table if not args.units or r["unit"] in args.units.split(",")]
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids.split(",")]
    work = ROOT / "build" / "mutants"
    killed = survived = broken = 0
    if not args.child:
        for row in rows:
            if row["id"] in same:
                print(f"mutant {row['id']}: duplicate of row {same[row['id']]}, counted once")
        return run_parallel(args, [r for r in rows if r["id"] not in same])
    files = subprocess.run(["git", "ls-files"], cwd=ROOT, capture_output=True, text=True,
                           check=True).stdout.split()
    for row in rows:
        copy = work / f"m{row['id']}"
        shutil.rmtree(copy, ignore_errors=True)
        for name in files:
            dest = copy / name
            dest.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(ROOT / name, dest)
        target = copy / "rtl" / row["file"]
        text = mutate(target.read_text(), row)
        if text is None:
            print(f"mutant {row['id']}: line gone")
            broken += 1
            continue
        target.write_text(text)
        lint = subprocess.run(["make", "-s", "lint-build"], cwd=copy, capture_output=True,
                              text=True)
        if lint.returncode != 0:
            print(f"mutant {row['id']} ({row['unit']}): does not build")
            broken += 1
            continue
        venv = ROOT / "build" / "venv"
        extra = [f"VENV={venv}", f"STIM_DIR={ROOT / 'build' / 'stim'}"] if venv.exists() else []
        proc = subprocess.Popen(["make", "-s", row["test"]] + extra, cwd=copy,
                                stdout=subprocess.PIPE, stderr=subprocess.PIPE, text=True,
                                start_new_session=True)
        try:
            stdout, stderr = proc.communicate(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            stop_session(proc.pid)
            proc.communicate()
            print(f"mutant {row['id']} ({row['unit']}): wall-clock time-out, not a kill")
            survived += 1
            continue
        log = stdout + stderr
        (copy / "mutant.log").write_text(log)
        if proc.returncode != 0:
            print(f"mutant {row['id']} ({row['unit']}): killed by {row['test']}")
            killed += 1
        else:
            print(f"mutant {row['id']} ({row['unit']}): SURVIVED {row['test']}")
            survived += 1
    return 1 if survived or broken else 0


def session_pids(sid):
    pids = []
    for entry in Path("/proc").glob("[0-9]*"):
        try:
            fields = (entry / "stat").read_text().rsplit(")", 1)[1].split()
        except (OSError, IndexError):
            continue
        if fields[0] != "Z" and int(fields[3]) == sid:
            pids.append(int(entry.name))
    return pids


def stop_session(sid):
    # A test under timeout runs in a process group of its own, so every
    # process of the session that make leads is killed, until none is left
    for _ in range(50):
        pids = session_pids(sid)
        if not pids:
            return
        for pid in pids:
            try:
                os.kill(pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
        time.sleep(0.1)


def run_parallel(args, rows):
    # One process per row, each with its own copy of the tree
    base = [sys.executable, __file__, "run", "--child", "--timeout", str(args.timeout)]
    pending = list(rows)
    running = []
    outputs = []
    start = time.time()
    while pending or running:
        while pending and len(running) < args.jobs:
            row = pending.pop(0)
            running.append(subprocess.Popen(base + ["--ids", row["id"]], stdout=subprocess.PIPE,
                                            text=True))
        for proc in list(running):
            if proc.poll() is not None:
                running.remove(proc)
                text = proc.stdout.read()
                outputs.append(text)
                print(text, end="", flush=True)
        time.sleep(1)
    killed = survived = broken = known = proved = waived = 0
    listed = known_survivors()
    print(f"mutants: {len(rows)} rows run in {time.time() - start:.0f} s, {args.jobs} at a time")
    for text in outputs:
        for line in text.splitlines():
            if line.startswith("mutant ") and ":" in line:
                killed += "killed" in line
                lost = ("SURVIVED" in line) or ("time-out" in line)
                ident = line.split()[1]
                if lost and ident in listed:
                    reason = listed[ident]
                    if reason.startswith("waived"):
                        print(f"  WAIVED mutant {ident}: {reason}")
                        waived += 1
                    elif "proved equivalent" in reason and proof_passed(ident):
                        print(f"  EQUIVALENT mutant {ident}: {reason}")
                        proved += 1
                    else:
                        print(f"  KNOWN-FAIL mutant {ident}: {reason}")
                        known += 1
                else:
                    survived += lost
                broken += ("does not build" in line) or ("line gone" in line)
    print(f"mutants: {killed} killed, {proved} proved equivalent, {waived} waived, "
          f"{survived + known} survived ({known} listed as known), {broken} not built")
    # A known survivor is listed in the README and does not fail the run, as
    # in the test suite, but a row that does not build does
    passed = killed + proved + waived
    failed = survived + broken
    print(f"mutants: {passed} passed, {failed} failed, {known} known failures")
    return 1 if failed else 0


def proof_passed(ident):
    # A row counts as equivalent only once make mutant-proofs has passed it
    status = ROOT / "build" / "mutant_proofs" / f"row{ident}" / "result"
    return status.exists() and status.read_text().startswith("PASS")


def known_survivors():
    # Lines "mutant:<id><TAB>reason" of dv/known_failures.txt
    listed = {}
    path = ROOT / "dv" / "known_failures.txt"
    for line in path.read_text().splitlines():
        if line.startswith("mutant:") and "\t" in line:
            ident, reason = line[len("mutant:"):].split("\t", 1)
            listed[ident] = reason
    return listed


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--count", type=int, default=30)
    # Later draws for new units name the file prefixes they draw from
    p_draw.add_argument("--files", default="")
    p_run = sub.add_parser("run")
    p_run.add_argument("--units", default="")
    p_run.add_argument("--jobs", type=int, default=1)
    p_run.add_argument("--ids", default="")
    # A child runs its rows one by one and leaves the summary to its parent
    p_run.add_argument("--child", action="store_true")
    p_run.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    if args.cmd == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
