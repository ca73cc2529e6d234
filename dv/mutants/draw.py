#!/usr/bin/env python3
"""Mutant draw"""

import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
SEED_TEXT = "aude-mvs mutants"

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" >= ", " > "),
    (" > ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("~", ""),
    ("!", ""),
]

SKIP = re.compile(r"^\s*(//|`|localparam|parameter|input|output|inout|wire|reg|integer|genvar|module|endmodule|function|endfunction|end|begin|case|endcase|default|else\s*$)")


def mutate(text):
    for old, new in OPERATORS:
        position = text.find(old)
        if old == "!" and position >= 0 and text[position:position + 2] == "!=":
            continue
        if position >= 0:
            return text[:position] + new + text[position + len(old):]
    return None


def candidates(files):
    lines = []
    for path in files:
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, start=1):
                text = text.rstrip("\n")
                code = text.split("//")[0]
                if not code.strip() or SKIP.match(code):
                    continue
                if mutate(code) is not None:
                    lines.append("%s:%d" % (path, number))
    return lines


def shuffle(lines, count):
    result = subprocess.run(["bash", "-c", "shuf -n %d --random-source=<(yes '%s')" % (count, SEED_TEXT)],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--kind", choices=["control", "datapath"], required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    # Read existing rows; later draws only add rows
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            rows = [line.rstrip("\n").split("\t") for line in handle if line.strip() and not line.startswith("#")]
    taken = {(row[3], row[4]) for row in rows}
    next_id = 1 + max([int(row[0][1:]) for row in rows] or [0])

    # Draw lines once with shuf
    pool = [line for line in candidates(args.files) if tuple(line.rsplit(":", 1)) not in taken]
    drawn = shuffle(pool, args.count)

    new_rows = []
    for place in drawn:
        path, number = place.rsplit(":", 1)
        with open(os.path.join(ROOT, path)) as handle:
            text = handle.read().splitlines()[int(number) - 1]
        code, _, comment = text.partition("//")
        mutated = mutate(code) + (("//" + comment) if comment else "")
        new_rows.append(["M%02d" % next_id, args.unit, args.kind, path, number,
                         text.strip(), mutated.strip(), args.test, ""])
        next_id += 1

    exists = os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if not exists:
            handle.write("# Deliberate test bugs. Each row is applied to a copy of the RTL, never to the product,\n")
            handle.write("# and run against the named test, which must fail. Columns: id, unit, kind, file, line,\n")
            handle.write("# old text, new text, test, waiver reason (empty when not waived).\n")
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
            print("drew %s %s:%s  %s  ->  %s" % (row[0], row[3], row[4], row[5], row[6]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
