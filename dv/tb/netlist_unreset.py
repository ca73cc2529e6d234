#!/usr/bin/env python3
"""Netlist copy with an unreset output flop"""

import argparse
import re
import sys

# Cells that pass one input A to their output unchanged or inverted
PASS_CELL = re.compile(r"^(INV|BUF|HB)[A-Za-z0-9]*_ASAP7_75t_[RLS]$")
FLOP_CELL = re.compile(r"^DFF[A-Za-z0-9]*_ASAP7_75t_[RLS]$")
UNRESET_FLOP = "DFFHQNx1_ASAP7_75t_R"
OUTPUT_PINS = ("Y", "QN", "Q", "CON", "SN")

INSTANCE_START = re.compile(r"^\s*([A-Za-z_][A-Za-z0-9_$]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$\[\]]*)\s*\($")
PIN = re.compile(r"\.([A-Za-z0-9_]+)\(\s*([^()]*?)\s*\)")
ASSIGN = re.compile(r"^\s*assign\s+(\S+)\s*=\s*(\S+)\s*;")


def log(text):
    print(f"netlist_unreset: {text}", flush=True)


def normal(net):
    """Write a net as the netlist spells it in a pin connection"""
    return net.strip()


def top_instances(path, top):
    """Yield (first line, last line, cell, name, pins) of each instance of the top module"""
    in_top = False
    block = None
    with open(path) as handle:
        for number, line in enumerate(handle):
            if not in_top:
                if re.match(rf"^\s*module\s+{re.escape(top)}\s*\(", line):
                    in_top = True
                continue
            if block is None:
                if line.strip().startswith("endmodule"):
                    return
                match = INSTANCE_START.match(line)
                if match and match.group(1) not in ("module", "input", "output", "wire", "assign"):
                    block = [number, match.group(1), match.group(2), []]
                continue
            block[3].append(line)
            if line.strip() == ");":
                pins = dict(PIN.findall("".join(block[3])))
                yield block[0], number, block[1], block[2], pins
                block = None


def top_assigns(path, top):
    in_top = False
    assigns = {}
    with open(path) as handle:
        for line in handle:
            if not in_top:
                in_top = bool(re.match(rf"^\s*module\s+{re.escape(top)}\s*\(", line))
                continue
            if line.strip().startswith("endmodule"):
                break
            match = ASSIGN.match(line)
            if match:
                assigns[normal(match.group(1))] = normal(match.group(2))
    return assigns


def find_driver(path, top, net):
    for first, last, cell, name, pins in top_instances(path, top):
        for pin in OUTPUT_PINS:
            if pin in pins and normal(pins[pin]) == net:
                return first, last, cell, name, pins
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("copy")
    parser.add_argument("port")
    parser.add_argument("--top", default="amv_m2m_top")
    args = parser.parse_args()

    # Follow the port back through assignments, buffers and inverters to a flop
    assigns = top_assigns(args.netlist, args.top)
    net = args.port
    while True:
        seen = set()
        while net in assigns and net not in seen:
            seen.add(net)
            net = assigns[net]
        log(f"looking for the driver of {net}")
        driver = find_driver(args.netlist, args.top, net)
        if driver is None:
            sys.exit(f"netlist_unreset: no cell drives {net}")
        first, last, cell, name, pins = driver
        log(f"{net} is driven by {cell} {name}")
        if FLOP_CELL.match(cell):
            break
        if not PASS_CELL.match(cell) or "A" not in pins:
            sys.exit(f"netlist_unreset: {args.port} reaches {cell} {name} before any flop")
        net = normal(pins["A"])

    if "RESETN" not in pins and "SETN" not in pins:
        sys.exit(f"netlist_unreset: {name} ({cell}) has no asynchronous set or reset")
    if "QN" not in pins or "D" not in pins or "CLK" not in pins:
        sys.exit(f"netlist_unreset: {name} ({cell}) has pins {sorted(pins)}")

    # Write the copy with that flop replaced
    replacement = [
        f"  {UNRESET_FLOP} {name} (\n",
        f"    .QN({pins['QN']}),\n",
        f"    .CLK({pins['CLK']}),\n",
        f"    .D({pins['D']})\n",
        "  );\n",
    ]
    with open(args.netlist) as source, open(args.copy, "w") as target:
        for number, line in enumerate(source):
            if number == first:
                target.writelines(replacement)
            elif first < number <= last:
                continue
            else:
                target.write(line)
    log(f"wrote {args.copy} with {name} as {UNRESET_FLOP}, its SETN and RESETN left open")
    print(f"unreset flop {name} drives {args.port}")


if __name__ == "__main__":
    main()
