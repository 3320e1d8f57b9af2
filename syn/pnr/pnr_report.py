#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout signoff table of routed units
# =============================================================================

import sys
from pathlib import Path

CORNERS = ("WC", "BC")

SIGNOFF_KEYS = ["cells", "macros", "area_um2", "utilization_percent", "unrouted_nets"] + [
    f"{kind}_slack_ps_{corner}" for corner in CORNERS for kind in ("setup", "hold")
]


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
            values[words[0]] = float(words[1])
        except ValueError:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'") from None
    missing = [key for key in keys if key not in values]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return values


def read_unit(folder):
    unit = folder.name
    reports = folder / "flow" / "reports" / "asap7" / unit / "base"
    figures = read_pairs(reports / "6_signoff.rpt", SIGNOFF_KEYS)
    figures.update(read_pairs(reports / "5_route_signoff.rpt", ["drc_violations"]))
    figures.update(read_pairs(folder / "flow" / "run_time", ["run_time_s"]))
    figures.update(read_pairs(folder / "equiv" / "result", ["equivalence_exit"]))

    # A layout run again on its own leaves the check of the last netlist behind
    netlist = folder / "flow" / "results" / "asap7" / unit / "base" / "6_final.v"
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
    ("Unit", 12),
    ("Cells", 9),
    ("Macros", 7),
    ("Area um2", 10),
    ("Util %", 7),
    ("WC setup", 9),
    ("WC hold", 8),
    ("BC setup", 9),
    ("BC hold", 8),
    ("Minutes", 8),
    ("Result", 6),
]


def row(unit, figures, result):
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
        f"{figures['run_time_s'] / 60:.1f}",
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
            print(f"{folder.name.ljust(12)} no result: {error}")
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
