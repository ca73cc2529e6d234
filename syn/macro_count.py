#!/usr/bin/env python3
"""Memory macros of an elaborated design, counted through its module hierarchy."""

import argparse
import collections
import re
import sys

MODULE_RE = re.compile(r"^module\s+(\\\S+|[A-Za-z0-9_$]+)\s*\((.*?)^endmodule", re.S | re.M)
INSTANCE_RE = re.compile(r"^\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s+(?:#\(.*?\)\s*)?(\\\S+|[A-Za-z_][A-Za-z0-9_$\[\]]*)\s*\(",
                         re.S | re.M)
CELL_RE = re.compile(r"^\s*cell\s*\(\s*\"?([A-Za-z0-9_]+)\"?\s*\)")
AREA_RE = re.compile(r"^\s*area\s*:\s*([0-9.eE+-]+)")


def read_macros(paths):
    """Map each macro of the Liberty files to its area."""
    areas = {}
    for path in paths:
        cell = None
        with open(path) as handle:
            for line in handle:
                match = CELL_RE.match(line)
                if match:
                    cell = match.group(1)
                    continue
                match = AREA_RE.match(line)
                if match and cell is not None and cell not in areas:
                    areas[cell] = float(match.group(1))
    return areas


def read_modules(path, macros):
    """Map each module to the count of each module or macro it instantiates."""
    text = open(path).read()
    bodies = {match.group(1): match.group(2) for match in MODULE_RE.finditer(text)}
    children = {}
    for name, body in bodies.items():
        count = collections.Counter()
        for match in INSTANCE_RE.finditer(body):
            kind = match.group(1)
            if kind in bodies or kind in macros:
                count[kind] += 1
        children[name] = count
    return children


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("design", help="elaborated design with its modules kept")
    parser.add_argument("top")
    parser.add_argument("--liberty", nargs="+", required=True, help="Liberty files of the macros")
    parser.add_argument("--depth", type=int, default=3, help="levels of units to list below the top")
    args = parser.parse_args()

    # Read the macros and the hierarchy
    print(f"macro count: {args.top}, reading {args.design}", file=sys.stderr)
    macros = read_macros(args.liberty)
    children = read_modules(args.design, macros)
    if args.top not in children:
        print(f"macro count: no module {args.top} in {args.design}", file=sys.stderr)
        return 1

    # Sum the macros below each module
    totals = {}

    def total(module):
        if module not in totals:
            count = collections.Counter()
            for kind, number in children[module].items():
                if kind in macros:
                    count[kind] += number
                else:
                    for macro, below in total(kind).items():
                        count[macro] += number * below
            totals[module] = count
        return totals[module]

    # List the units that hold macros
    kinds = sorted(macros)
    print(" ".join(["unit", "instances"] + kinds + ["macros", "area_um2"]))

    def row(label, instances, count):
        area = sum(count[kind] * macros[kind] for kind in kinds)
        print(" ".join([label, str(instances)] + [str(count[kind]) for kind in kinds]
                       + [str(sum(count.values())), f"{area:.1f}"]))

    def walk(module, path, depth):
        for kind, number in sorted(children[module].items()):
            if kind in macros or not sum(total(kind).values()):
                continue
            row(path + "/" + kind.lstrip("\\"), number, total(kind))
            if depth < args.depth:
                walk(kind, path + "/" + kind.lstrip("\\"), depth + 1)

    row(args.top, 1, total(args.top))
    walk(args.top, args.top, 1)
    return 0


if __name__ == "__main__":
    sys.exit(main())
