#!/usr/bin/env python3
# =============================================================================
# synth_report.py : summary of the synthesis reports of one top
# =============================================================================

import re
import sys
from pathlib import Path

FLOP_PREFIXES = ("DFF", "ASYNC_DFF", "SDF", "DHL", "DLL", "ICG")
MACRO_PREFIXES = ("fakeram", "fakeregfile")
PATH_COUNT = 10
WORST_COUNT = 5


class ReportError(Exception):
    pass


def read(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


# =============================================================================
# Slack and totals
# =============================================================================

FIGURES = ("cells", "registers", "area", "period", "estimate_slack", "ideal_worst_slack",
           "ideal_total_negative_slack")


def parse_figures(lines):
    figures = {}
    for line in lines:
        match = re.fullmatch(r"(\w+) (-?[\d.]+)", line.strip())
        if not match or match.group(1) not in FIGURES:
            raise ReportError(f"figure line not parsed: {line}")
        figures[match.group(1)] = float(match.group(2))
    for key in FIGURES:
        if key not in figures:
            raise ReportError(f"figures lack '{key}'")
    return figures


# =============================================================================
# Cells by module
# =============================================================================

def parse_stat(lines):
    modules = {}
    current = None
    for line in lines:
        text = line.strip()
        header = re.fullmatch(r"=== (\S+)(?: \S+)? ===", text)
        if header:
            name = header.group(1)
            current = {"cells": {}, "subs": {}, "own": 0} if name != "design" else None
            if current is not None:
                modules[name] = current
            continue
        if not text or current is None:
            continue
        if re.fullmatch(r"\d+\s+-\s+(ports|port bits|submodules)", text):
            continue
        if text.startswith("Chip area for") or text.startswith("of which used for"):
            continue
        match = re.fullmatch(r"(\d+)\s+([\d.]+)\s+cells", text)
        if match:
            current["own"] = int(match.group(1))
            continue
        match = re.fullmatch(r"(\d+)\s+([\d.]+)\s+(\S+)", text)
        if match:
            current["cells"][match.group(3)] = int(match.group(1))
            continue
        match = re.fullmatch(r"(\d+)\s+-\s+(\S+)", text)
        if match:
            current["subs"][match.group(2)] = int(match.group(1))
            continue
        raise ReportError(f"stat line not parsed: {line}")
    if not modules:
        raise ReportError("stat report has no module")
    return modules


def rollup(modules, name, seen=()):
    if name not in modules:
        raise ReportError(f"stat report lacks module {name}")
    if name in seen:
        raise ReportError(f"module {name} instantiates itself")
    module = modules[name]
    total = {"cells": module["own"], "flops": 0, "macros": {}}
    for cell, count in module["cells"].items():
        if cell.startswith(FLOP_PREFIXES):
            total["flops"] += count
        if cell.startswith(MACRO_PREFIXES):
            total["macros"][cell] = total["macros"].get(cell, 0) + count
    for sub, count in module["subs"].items():
        inner = rollup(modules, sub, seen + (name,))
        total["cells"] += count * inner["cells"]
        total["flops"] += count * inner["flops"]
        for cell, number in inner["macros"].items():
            total["macros"][cell] = total["macros"].get(cell, 0) + count * number
    return total


# =============================================================================
# Worst paths
# =============================================================================

def parse_paths(lines, allow_empty=False):
    paths = []
    path = None
    for line in lines:
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        match = re.fullmatch(r"Endpoint (\S+), slack (-?[\d.]+)", text)
        if match:
            path = {"end": match.group(1), "slack": float(match.group(2)), "start": None, "cells": 0}
            paths.append(path)
            continue
        if path is None:
            raise ReportError(f"path line before any endpoint: {line}")
        match = re.fullmatch(r"Startpoint (\S+?)(?:/CLK|/CK)?(?:, .*| \(.*\))?", text)
        if match:
            path["start"] = match.group(1)
            continue
        if text.startswith("delay "):
            continue
        if re.fullmatch(r"-?[\d.]+\s+-?[\d.]+\s+[v^]\s+\d+\s+[\d.]+\s+[\d.]+\s+.*\(\S+\).*", text):
            path["cells"] += 1
            continue
        if re.fullmatch(r"-?[\d.]+\s+(arrival at .*|required|slack .*)", text):
            continue
        if re.fullmatch(r"-?[\d.]+\s+-?[\d.]+\s+(input|output) delay.*", text):
            continue
        raise ReportError(f"path line not parsed: {line}")
    if not paths and not allow_empty:
        raise ReportError("path report has no path")
    for entry in paths:
        if entry["start"] is None:
            raise ReportError(f"path to {entry['end']} has no startpoint")
    return paths


ESTIMATE_PATH_RE = re.compile(
    r"Path from (\S+?)(?:/Q|/QN)? to (\S+): starts at (-?[\d.]+), arrives at (-?[\d.]+), "
    r"is needed at (-?[\d.]+), slack (-?[\d.]+)")
ESTIMATE_ROW_RE = re.compile(r"-?[\d.]+\s+[\d.]+\s+[\d.]+\s+\d+\s+\S+( \(.*\))?")
ESTIMATE_HEAD = ("Figures ", "Times count ", "Cells have no names ")
ESTIMATE_TRAILER = "Operators that were built whole"
INNER_PORT_RE = re.compile(r"/\w+_[io](\[\d+\])?$")


def parse_estimate_paths(lines):
    paths = []
    state = "none"
    module = None
    for line in lines:
        text = line.strip()
        header = re.match(r"Module (\S+):", text)
        if header:
            module = header.group(1)
            state = "header"
            continue
        if state == "none":
            raise ReportError(f"estimate line before any module: {line}")
        if state == "trailer" or not text:
            continue
        match = ESTIMATE_PATH_RE.fullmatch(text)
        if match:
            # A port of the module is named alone, and a port of a module
            # below it by instance and a name that ends in _i or _o
            ends = re.match(r"Path from (\S+) to (\S+):", text).groups()
            paths.append({"start": match.group(1), "end": match.group(2),
                          "slack": float(match.group(6)), "cells": 0, "module": module,
                          "port": any("/" not in end for end in ends),
                          "inner_port": any(INNER_PORT_RE.search(end) for end in ends)})
            state = "path"
            continue
        if text.startswith(ESTIMATE_TRAILER):
            state = "trailer"
            continue
        if state == "header" and text.startswith(ESTIMATE_HEAD):
            continue
        if state == "path" and (text.startswith("arrival ") or ESTIMATE_ROW_RE.fullmatch(text)):
            if not text.startswith("arrival "):
                paths[-1]["cells"] += 1
            continue
        raise ReportError(f"estimate line not parsed: {line}")
    if not paths:
        raise ReportError("estimate report has no path")
    return sorted(paths, key=lambda path: path["slack"])


# =============================================================================
# Summary
# =============================================================================

def main():
    if len(sys.argv) != 3:
        sys.exit("usage: synth_report.py FOLDER TOP")
    folder = Path(sys.argv[1])
    top = sys.argv[2]

    figures = parse_figures(read(folder, f"{top}.figures"))
    modules = parse_stat(read(folder, f"{top}.stat.rpt"))
    paths = parse_paths(read(folder, f"{top}.paths.rpt"))[:PATH_COUNT]
    unit_paths = parse_paths(read(folder, f"{top}.units.rpt"), allow_empty=True)
    latest = parse_estimate_paths(read(folder, f"{top}.estimate.rpt"))

    # A module built apart from the top gets a guessed share of the period at
    # each port, so a path to or from such a port is no real path. The border
    # runs time these.
    for path in latest:
        path["guessed"] = path["port"] if path["module"] != top else path["inner_port"]
    real = [path for path in latest if not path["guessed"]]
    if not real:
        raise ReportError("estimate report has no path off the guessed ports")

    print(f"Top {top}, clock {figures['period']:.0f} ps")
    print(f"Worst setup slack, layout estimate : {figures['estimate_slack']:.0f} ps")
    print(f"Worst setup slack, no guessed port : {real[0]['slack']:.1f} ps, "
          f"{label(real[0], top)}")
    print(f"Worst setup slack, ideal clock     : {figures['ideal_worst_slack']:.1f} ps")
    print(f"Total negative slack, ideal clock  : {figures['ideal_total_negative_slack']:.1f} ps")
    print(f"Cells {figures['cells']:.0f}, registers {figures['registers']:.0f}, "
          f"area {figures['area']:.0f} um2")
    print()

    for path in latest:
        path["start"] = label(path, top).split(" -> ")[0]
        if path["guessed"]:
            path["end"] += " [guessed port share]"
    print_paths(f"{WORST_COUNT} worst paths, layout estimate", latest[:WORST_COUNT])
    print()

    glue = {top: {**modules[top], "subs": {}}}
    units = {f"{top} (glue)": add_unit(None, 1, rollup(glue, top))}
    for sub, count in sorted(modules[top]["subs"].items()):
        # Variants of one unit by parameters (erw_qmem_bank__hash) share a line
        name = re.sub(r"(__[0-9a-f]+|\$\w+)$", "", sub)
        units[name] = add_unit(units.get(name), count, rollup(modules, sub))

    print("Cells, flops and macros of all instances of each unit")
    print(f"{'unit':<18} {'count':>5} {'cells':>9} {'flops':>8}  macros")
    for name, unit in units.items():
        macros = ", ".join(f"{number} x {cell}" for cell, number in sorted(unit["macros"].items()))
        print(f"{name:<18} {unit['count']:>5} {unit['cells']:>9} {unit['flops']:>8}"
              f"  {macros or '-'}")
    print()

    print_paths("Latest paths of each kind in each module, layout estimate", latest)
    print()
    print_paths(f"{len(paths)} worst endpoints, ideal clock and fan-out wires before repair", paths)
    print()
    print_paths("Worst endpoint of each unit instance, ideal clock", sorted(
        unit_paths, key=lambda path: path["slack"]))


def label(path, top):
    module = f"({path['module']}) " if path["module"] != top else ""
    return f"{module}{path['start']} -> {path['end']}"


def add_unit(unit, count, total):
    unit = unit or {"count": 0, "cells": 0, "flops": 0, "macros": {}}
    unit["count"] += count
    unit["cells"] += count * total["cells"]
    unit["flops"] += count * total["flops"]
    for cell, number in total["macros"].items():
        unit["macros"][cell] = unit["macros"].get(cell, 0) + count * number
    return unit


def print_paths(title, paths):
    print(title)
    print(f"{'slack':>8} {'levels':>6}  startpoint -> endpoint")
    for path in paths:
        print(f"{path['slack']:>8.1f} {path['cells'] - 1:>6}  {path['start']} -> {path['end']}")


if __name__ == "__main__":
    try:
        main()
    except ReportError as error:
        sys.exit(f"synth_report: {error}")
