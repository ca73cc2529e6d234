#!/usr/bin/env python3
"""Layout results of routed units."""

import argparse
import pathlib
import sys

FIGURES = ["cells", "macros", "area", "utilisation", "nets", "unrouted", "drc", "ports_without_delay",
           "setup_WC", "hold_WC", "setup_BC", "hold_BC", "clocks"]
CROSSINGS = ["clk_panel_clk", "panel_clk_clk"]
CELLS_MAX = 40000


def read_pairs(path):
    pairs = {}
    if path.exists():
        for line in path.read_text().splitlines():
            words = line.split()
            if len(words) == 2:
                pairs[words[0]] = words[1]
    return pairs


def judge(folder):
    unit = folder.name
    module = read_pairs(folder / "parameters.txt").get("module", unit)
    report = read_pairs(folder / "flow" / "reports" / "asap7" / module / "base" / "unit_report.txt")
    report.update(read_pairs(folder / "equivalence.txt"))
    report.update(read_pairs(folder / "times.txt"))
    report.update(read_pairs(folder / "parameters.txt"))
    synthesis = read_pairs(folder / "syn" / "summary.txt")
    if "cells" in synthesis:
        report["synthesis_cells"] = synthesis["cells"]
    for key, value in synthesis.items():
        if key.startswith("crossing_") or key == "clocks":
            report["synthesis_" + key] = value
    faults = []

    # Name a unit that is too large for a layout of its own
    if int(report.get("synthesis_cells", "0")) > CELLS_MAX and "cells" not in report:
        return unit, report, [f"{report['synthesis_cells']} cells after synthesis, above {CELLS_MAX}"]

    # Refuse a missing section
    for key in FIGURES + ["equivalence_exit"]:
        if key not in report:
            faults.append(f"no {key}")

    # Check the figures
    if report.get("unrouted", "0") != "0":
        faults.append(f"{report['unrouted']} nets unrouted")
    if report.get("drc", "0") != "0":
        faults.append(f"{report['drc']} router violations")
    if report.get("ports_without_delay", "0") != "0":
        faults.append(f"{report['ports_without_delay']} ports without a minimum or maximum delay")
    for key in ["setup_WC", "hold_WC", "setup_BC", "hold_BC"]:
        if key in report and float(report[key]) < 0:
            faults.append(f"{key} {report[key]} ps")
        elif key in report and float(report[key]) >= 1e29:
            faults.append(f"{key}: no path timed")
    if report.get("equivalence_exit", "0") != "0":
        faults.append(f"equivalence exit {report['equivalence_exit']}")

    # Check the paths between the clocks against their bound, in synthesis and in the layout
    summary = folder / "syn" / "summary.txt"
    named = summary.read_text() if summary.exists() else ""
    two_clocks = "insertion_panel_clk" in report or "panel_clk" in named or \
        int(report.get("clocks", "1")) > 1 or int(report.get("synthesis_clocks", "1")) > 1
    for stage, prefix in [("layout", ""), ("synthesis", "synthesis_")]:
        if not two_clocks:
            break
        for crossing in CROSSINGS:
            paths = report.get(f"{prefix}crossing_paths_{crossing}")
            slack = report.get(f"{prefix}crossing_slack_{crossing}")
            if paths is None or slack is None:
                faults.append(f"no {stage} crossing {crossing}")
            elif int(paths) == 0:
                faults.append(f"no {stage} path {crossing}")
            elif float(slack) < 0:
                faults.append(f"{stage} crossing {crossing} {slack} ps")
    return unit, report, faults


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folders", nargs="+", type=pathlib.Path)
    args = parser.parse_args()

    failed = False
    crossing_columns = [f"{prefix}crossing_slack_{crossing}" for prefix in ["synthesis_", ""]
                        for crossing in CROSSINGS]
    columns = ["unit", "parameters", "synthesis_cells"] + FIGURES + crossing_columns + \
        ["insertion_clk", "equivalence_exit", "synthesis_s", "layout_s", "equivalence_s", "result"]
    print(" ".join(columns))
    for folder in args.folders:
        unit, report, faults = judge(folder)
        result = "pass" if not faults else "FAIL (" + ", ".join(faults) + ")"
        failed = failed or bool(faults)
        print(" ".join([unit] + [report.get(key, "-") for key in columns[1:-1]] + [result]))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
