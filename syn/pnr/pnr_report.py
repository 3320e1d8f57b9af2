#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout signoff table of routed units
# =============================================================================

import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

SIGNOFF_KEYS = [
    "cells",
    "macros",
    "area_um2",
    "utilization_percent",
    "unrouted_nets",
    "port_reference_late_ps",
    "port_reference_early_ps",
    "register_clock_min_ps",
    "register_clock_max_ps",
] + [f"{kind}_slack_ps_{corner}" for corner in CORNERS for kind in ("setup", "hold")]

PEAK_MEMORY = re.compile(r"Peak memory: (\d+)KB")


class ReportError(Exception):
    pass


# =============================================================================
# Report files
# =============================================================================


def read_pairs(path, keys):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) != 2:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        try:
            value = float(words[1])
        except ValueError:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'") from None
        if not math.isfinite(value):
            raise ReportError(f"{path}:{number}: no finite value in '{line}'")
        if words[0] in values:
            raise ReportError(f"{path}:{number}: {words[0]} given twice")
        values[words[0]] = value
    missing = [key for key in keys if key not in values]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return values


# The flow ends each step's log with the peak memory of that step
def read_peak_memory(logs):
    if not logs.is_dir():
        raise ReportError(f"{logs}: missing")
    peak = 0
    for path in sorted(logs.glob("*.log")):
        for match in PEAK_MEMORY.finditer(path.read_text(errors="replace")):
            peak = max(peak, int(match.group(1)))
    if peak == 0:
        raise ReportError(f"{logs}: no peak memory in the step logs")
    return peak / 1024 / 1024


def read_unit(folder):
    unit = folder.name
    flow = folder / "flow"
    reports = flow / "reports" / "asap7" / unit / "base"
    figures = read_pairs(reports / "6_signoff.rpt", SIGNOFF_KEYS)
    if figures["macros"] > 0 and "macro_clock_lead_ps" not in figures:
        raise ReportError(f"{reports / '6_signoff.rpt'}: no macro_clock_lead_ps")
    figures.update(read_pairs(reports / "5_route_signoff.rpt", ["drc_violations"]))
    figures.update(read_pairs(flow / "run_time", ["run_time_s"]))
    figures.update(read_pairs(folder / "equiv" / "result", ["equivalence_exit"]))
    figures["peak_memory_gb"] = read_peak_memory(flow / "logs" / "asap7" / unit / "base")

    # A layout run again on its own leaves the check of the last netlist behind
    netlist = flow / "results" / "asap7" / unit / "base" / "6_final.v"
    if not netlist.is_file():
        raise ReportError(f"{netlist}: missing")
    if (folder / "equiv" / "result").stat().st_mtime < netlist.stat().st_mtime:
        raise ReportError(f"{folder / 'equiv'}: older than the routed netlist")
    return figures


# =============================================================================
# Pass criteria
# =============================================================================


def misses(figures):
    found = []
    if figures["unrouted_nets"] > 0:
        found.append(f"{figures['unrouted_nets']:.0f} unrouted nets")
    if figures["drc_violations"] > 0:
        found.append(f"{figures['drc_violations']:.0f} router DRC violations")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            slack = figures[f"{kind}_slack_ps_{corner}"]
            if slack < 0:
                found.append(f"{kind} slack {slack:.1f} ps at {corner}")
    if figures["equivalence_exit"] != 0:
        found.append(f"equivalence not proved (exit {figures['equivalence_exit']:.0f})")
    return found


# =============================================================================
# Table
# =============================================================================

COLUMNS = [
    ("Unit", 15),
    ("Cells", 8),
    ("Macros", 7),
    ("Area um2", 9),
    ("Util %", 7),
    ("WC setup", 9),
    ("WC hold", 8),
    ("BC setup", 9),
    ("BC hold", 8),
    ("DRC", 5),
    ("Ref ps", 7),
    ("Macro lead", 11),
    ("Minutes", 8),
    ("Peak GB", 8),
    ("Result", 6),
]


def row(unit, figures, result):
    lead = figures.get("macro_clock_lead_ps")
    values = [
        unit,
        f"{figures['cells']:.0f}",
        f"{figures['macros']:.0f}",
        f"{figures['area_um2']:.0f}",
        f"{figures['utilization_percent']:.1f}",
        f"{figures['setup_slack_ps_WC']:.1f}",
        f"{figures['hold_slack_ps_WC']:.1f}",
        f"{figures['setup_slack_ps_BC']:.1f}",
        f"{figures['hold_slack_ps_BC']:.1f}",
        f"{figures['drc_violations']:.0f}",
        f"{figures['port_reference_late_ps']:.1f}",
        "-" if lead is None else f"{lead:.1f}",
        f"{figures['run_time_s'] / 60:.1f}",
        f"{figures['peak_memory_gb']:.1f}",
        result,
    ]
    return " ".join(value.ljust(width) for value, (_, width) in zip(values, COLUMNS))


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: pnr_report.py UNIT_FOLDER...")
    print(" ".join(title.ljust(width) for title, width in COLUMNS))
    failed = []
    for argument in sys.argv[1:]:
        folder = Path(argument)
        try:
            figures = read_unit(folder)
        except ReportError as error:
            print(f"{folder.name.ljust(15)} no result: {error}")
            failed.append(folder.name)
            continue
        found = misses(figures)
        print(row(folder.name, figures, "miss" if found else "pass"))
        for text in found:
            print(f"  {text}")
        if found:
            failed.append(folder.name)
    if failed:
        print(f"FAIL {' '.join(failed)}")
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
