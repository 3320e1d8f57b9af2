#!/usr/bin/env python3
# =============================================================================
# plant.py : apply one deliberate test bug to a tree copy
# =============================================================================

import argparse
import sys
from pathlib import Path


def read_rows(table):
    rows = []
    for number, text in enumerate(Path(table).read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 4 or not all(f.strip() for f in fields):
            sys.exit(f"{table}:{number}: expected four tab-separated fields")
        rows.append(fields)
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table")
    parser.add_argument("--count", action="store_true")
    parser.add_argument("--row", type=int)
    parser.add_argument("--tree")
    args = parser.parse_args()

    rows = read_rows(args.table)
    if args.count:
        print(len(rows))
        return
    if args.row is None or args.tree is None or not 0 <= args.row < len(rows):
        sys.exit("give --row within the table and --tree")

    # The original must match exactly one line, so the change stays one line
    name, original, planted, assertion = rows[args.row]
    path = Path(args.tree) / name
    lines = path.read_text().splitlines(keepends=True)
    hits = [i for i, line in enumerate(lines) if line.strip() == original.strip()]
    if len(hits) != 1:
        sys.exit(f"{name}: the original line matches {len(hits)} lines, expected one")
    line = lines[hits[0]]
    indent = line[: len(line) - len(line.lstrip())]
    lines[hits[0]] = indent + planted.strip() + "\n"
    path.write_text("".join(lines))
    print(f"planted {name}:{hits[0] + 1}: {planted.strip()}")
    print(f"expected {assertion}")


if __name__ == "__main__":
    main()
