#!/usr/bin/env python3
"""Area and registers of a flat netlist, grouped by instance path."""

import argparse
import collections
import gzip
import re
import sys

CELL_RE = re.compile(r"^\s*cell\s*\(\s*\"?([A-Za-z0-9_]+)\"?\s*\)")
AREA_RE = re.compile(r"^\s*area\s*:\s*([0-9.eE+-]+)")
INSTANCE_RE = re.compile(r"^\s+([A-Za-z_][A-Za-z0-9_$]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$\[\]]*)\s*\(")
MODULE_AREA_RE = re.compile(r"Chip area for module '\\?([^']+)':\s*([0-9.]+)")
MODULE_RE = re.compile(r"^module\s+([A-Za-z0-9_$]+)")


def read_liberty_areas(paths):
    """Map each cell of the Liberty files to its area."""
    areas = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        cell = None
        with opener(path, "rt") as handle:
            for line in handle:
                match = CELL_RE.match(line)
                if match:
                    cell = match.group(1)
                    continue
                match = AREA_RE.match(line)
                if match and cell is not None and cell not in areas:
                    areas[cell] = float(match.group(1))
    return areas


def read_module_areas(path):
    """Map each kept module of the cell report to its area."""
    areas = {}
    with open(path) as handle:
        for line in handle:
            match = MODULE_AREA_RE.search(line)
            if match:
                areas[match.group(1)] = float(match.group(2))
    return areas


def unit_of(name, depth):
    """Cut an instance path to its first depth levels."""
    name = name.lstrip("\\")
    name = re.sub(r"\$.*$", "", name)
    parts = re.findall(r"[^.\[\]]+(?:\[[0-9]+\])?", name)
    hierarchy = [part for part in parts[:-1]]
    if not hierarchy:
        return "(top level)"
    return ".".join(hierarchy[:depth])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("cells", help="cell usage report with the area of each kept module")
    parser.add_argument("top")
    parser.add_argument("--depth", type=int, default=3)
    parser.add_argument("--count", type=int, default=10)
    parser.add_argument("--liberty", nargs="+", required=True)
    args = parser.parse_args()

    # Read the cell and module areas
    cell_areas = read_liberty_areas(args.liberty)
    module_areas = read_module_areas(args.cells)
    print(f"area: {len(cell_areas)} cells, {len(module_areas)} kept modules", file=sys.stderr)

    # Sum the top module's instances by path
    area = collections.Counter()
    registers = collections.Counter()
    unknown = set()
    in_top = False
    with open(args.netlist) as handle:
        for line in handle:
            if line.startswith("module "):
                match = MODULE_RE.match(line)
                in_top = match is not None and match.group(1) == args.top
                continue
            if not in_top:
                continue
            match = INSTANCE_RE.match(line)
            if not match:
                continue
            kind, name = match.groups()
            if kind in ("input", "output", "wire", "inout", "assign", "reg"):
                continue
            unit = unit_of(name, args.depth)
            if kind in cell_areas:
                area[unit] += cell_areas[kind]
                if kind.startswith("DFF") or kind.startswith("ASYNC_DFF"):
                    registers[unit] += 1
            elif kind in module_areas:
                area[unit] += module_areas[kind]
            else:
                unknown.add(kind)
    if unknown:
        print(f"area: no area for {sorted(unknown)}", file=sys.stderr)
        return 1

    # Report the largest units
    total = sum(area.values())
    print(f"total area {total:.0f} um2, {sum(registers.values())} register cells outside kept modules")
    print(f"{'unit':<48} {'area um2':>12} {'share':>7} {'registers':>10}")
    for unit, value in area.most_common(args.count):
        print(f"{unit:<48} {value:>12.0f} {100.0 * value / total:>6.1f}% {registers[unit]:>10}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
