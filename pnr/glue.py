#!/usr/bin/env python3
"""Own logic of a unit whose submodules are laid out apart.

cut: take the synthesized netlist of a unit whose submodules were kept as
black boxes, remove the boxes and bring every box pin that the unit's own
logic drives or reads out to a port of its own. Top-level ports that only
boxes use are removed. A record of what was cut is written beside the netlist.

join: put the boxes back into the routed netlist of the cut unit, so that it
can be proved equal to the unit's RTL with the same boxes.
"""

import argparse
import json
import pathlib
import re
import sys

TOKEN = re.compile(r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*|\d+'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\d+|[{}\[\]:,]")


class NetlistError(Exception):
    pass


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def split_statements(body):
    """Split a module body into statements, keeping escaped names whole."""
    statements = []
    start = 0
    index = 0
    length = len(body)
    while index < length:
        char = body[index]
        if char == "\\":
            while index < length and not body[index].isspace():
                index += 1
            continue
        if char == ";":
            statements.append(body[start:index].strip())
            start = index + 1
        index += 1
    rest = body[start:].strip()
    if rest:
        statements.append(rest)
    return [statement for statement in statements if statement]


def find_module(text, name):
    """Return the start and end offsets of one module, from 'module' to 'endmodule'."""
    match = re.search(r"(^|\n)\s*module\s+" + re.escape(name) + r"\s*\(", text)
    if not match:
        raise NetlistError(f"no module {name}")
    start = match.start() if match.group(1) == "" else match.start() + 1
    end = text.find("endmodule", match.end())
    if end < 0:
        raise NetlistError(f"module {name} has no endmodule")
    return start, end


def parse_range(text):
    match = re.fullmatch(r"\[\s*(-?\d+)\s*:\s*(-?\d+)\s*\]", text.strip())
    if not match:
        raise NetlistError(f"range not understood: {text}")
    return int(match.group(1)), int(match.group(2))


def range_bits(name, bounds):
    if bounds is None:
        return [(name, None)]
    msb, lsb = bounds
    step = -1 if msb >= lsb else 1
    return [(name, index) for index in range(msb, lsb + step, step)]


def parse_declarations(statements):
    """Map every declared name to (kind, range) from port and wire declarations."""
    declared = {}
    order = []
    for statement in statements:
        match = re.match(r"(input|output|inout|wire)\b\s*(signed\s+)?(\[[^\]]*\])?\s*(.*)$", statement, re.S)
        if not match:
            continue
        kind = match.group(1)
        bounds = parse_range(match.group(3)) if match.group(3) else None
        for name in split_names(match.group(4)):
            if kind == "wire" and name in declared:
                continue
            declared[name] = (kind, bounds)
            if kind != "wire":
                order.append(name)
    return declared, order


def split_names(text):
    names = []
    for word in re.findall(r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*", text):
        names.append(word)
    return names


def constant_bits(token):
    match = re.fullmatch(r"(\d+)'[sS]?([bBoOdDhH])([0-9a-fA-FxXzZ_?]+)", token)
    if not match:
        if re.fullmatch(r"\d+", token):
            value = int(token)
            return [("'", str((value >> index) & 1)) for index in range(31, -1, -1)]
        raise NetlistError(f"constant not understood: {token}")
    width = int(match.group(1))
    base = match.group(2).lower()
    digits = match.group(3).replace("_", "").lower()
    bits = []
    if base == "d":
        if any(char in "xz?" for char in digits):
            raise NetlistError(f"decimal constant with x or z: {token}")
        value = int(digits)
        bits = [str((value >> index) & 1) for index in range(width - 1, -1, -1)]
        return [("'", bit) for bit in bits]
    per_digit = {"b": 1, "o": 3, "h": 4}[base]
    for char in digits:
        if char in "xz?":
            bits.extend([{"?": "z"}.get(char, char)] * per_digit)
        else:
            value = int(char, 16 if base == "h" else 8 if base == "o" else 2)
            bits.extend(str((value >> index) & 1) for index in range(per_digit - 1, -1, -1))
    if len(bits) < width:
        pad = bits[0] if bits and bits[0] in "xz" else "0"
        bits = [pad] * (width - len(bits)) + bits
    return [("'", bit) for bit in bits[len(bits) - width:]]


def expression_bits(text, declared):
    """Bits of a connection or assign expression, most significant first."""
    tokens = TOKEN.findall(text)
    if "".join(tokens).replace(" ", "") != re.sub(r"\s+", "", text):
        raise NetlistError(f"expression not understood: {text}")
    position = [0]

    def peek():
        return tokens[position[0]] if position[0] < len(tokens) else None

    def take(expected=None):
        token = peek()
        if token is None or (expected is not None and token != expected):
            raise NetlistError(f"expected {expected} in: {text}")
        position[0] += 1
        return token

    def primary():
        token = peek()
        if token == "{":
            take("{")
            if re.fullmatch(r"\d+", peek() or "") and position[0] + 1 < len(tokens) and tokens[position[0] + 1] == "{":
                count = int(take())
                inner = concatenation()
                take("}")
                return inner * count
            bits = concatenation()
            take("}")
            return bits
        if token is not None and (token[0].isdigit()):
            return constant_bits(take())
        name = take()
        if name not in declared:
            raise NetlistError(f"undeclared name {name} in: {text}")
        bounds = declared[name][1]
        if peek() == "[":
            take("[")
            high = int(take())
            if peek() == ":":
                take(":")
                low = int(take())
                take("]")
                return range_bits(name, (high, low))
            take("]")
            return [(name, high)]
        return range_bits(name, bounds)

    def concatenation():
        bits = list(primary())
        while peek() == ",":
            take(",")
            bits.extend(primary())
        return bits

    if not tokens:
        return []
    bits = concatenation()
    if position[0] != len(tokens):
        raise NetlistError(f"trailing text in expression: {text}")
    return bits


def parse_instance(statement):
    """Return (cell, name, [(pin, expression)]) of an instance statement, or None."""
    match = re.match(r"([A-Za-z_][A-Za-z0-9_$]*)\s*", statement)
    if not match or match.group(1) in ("input", "output", "inout", "wire", "assign", "reg"):
        return None
    cell = match.group(1)
    index = match.end()
    if statement.startswith("#", index):
        depth = 0
        index = statement.index("(", index)
        while True:
            if statement[index] == "(":
                depth += 1
            elif statement[index] == ")":
                depth -= 1
                if depth == 0:
                    break
            index += 1
        index += 1
        while statement[index].isspace():
            index += 1
    name_match = re.compile(r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*").match(statement, index)
    if not name_match:
        raise NetlistError(f"instance name not found: {statement[:80]}")
    name = name_match.group(0)
    rest = statement[name_match.end():].strip()
    if not (rest.startswith("(") and rest.endswith(")")):
        raise NetlistError(f"instance {name} not understood")
    rest = rest[1:-1]
    connections = []
    index = 0
    while index < len(rest):
        if rest[index].isspace() or rest[index] == ",":
            index += 1
            continue
        if rest[index] != ".":
            raise NetlistError(f"instance {name}: only named connections are read")
        pin_match = re.compile(r"\.(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\(").match(rest, index)
        if not pin_match:
            raise NetlistError(f"instance {name}: pin not understood")
        depth = 1
        scan = pin_match.end()
        while depth:
            char = rest[scan]
            if char == "\\":
                while not rest[scan].isspace():
                    scan += 1
                continue
            if char == "(":
                depth += 1
            elif char == ")":
                depth -= 1
            scan += 1
        connections.append((pin_match.group(1), rest[pin_match.end():scan - 1].strip()))
        index = scan
    return cell, name, connections


def read_boxes(path):
    """Pin directions and widths of each box module in a boxes file."""
    boxes = {}
    text = strip_comments(path.read_text())
    for match in re.finditer(r"module\s+(\S+?)\s*\((.*?)\);(.*?)endmodule", text, re.S):
        pins = {}
        for statement in split_statements(match.group(3)):
            declaration = re.match(r"(input|output|inout)\b\s*(\[[^\]]*\])?\s*(.*)$", statement, re.S)
            if declaration:
                if declaration.group(1) == "inout":
                    raise NetlistError(f"box {match.group(1)} has an inout pin")
                bounds = parse_range(declaration.group(2)) if declaration.group(2) else None
                for name in split_names(declaration.group(3)):
                    pins[name] = (declaration.group(1), bounds)
        boxes[match.group(1)] = pins
    return boxes


def bit_text(bit):
    name, index = bit
    if name == "'":
        return f"1'b{index}"
    if index is None:
        return name + " " if name.startswith("\\") else name
    separator = " " if name.startswith("\\") else ""
    return f"{name}{separator}[{index}]"


def port_name(instance, pin):
    base = instance.lstrip("\\")
    base = re.sub(r"[^A-Za-z0-9]+", "_", base).strip("_")
    return f"box_{base}__{re.sub(r'[^A-Za-z0-9_]+', '_', pin.lstrip(chr(92)))}"


def declaration_text(kind, name, bounds):
    if bounds is None:
        return f"  {kind} {name};"
    return f"  {kind} [{bounds[0]}:{bounds[1]}] {name};"


def cut(args):
    text = args.netlist.read_text()
    boxes = read_boxes(args.boxes)
    start, end = find_module(text, args.top)
    module_text = strip_comments(text[start:end])
    header_end = module_text.index(";")
    header = module_text[:header_end]
    statements = split_statements(module_text[header_end + 1:])
    declared, _ = parse_declarations(statements)
    port_list = split_names(header[header.index("(") + 1:])

    box_statements = []
    kept = []
    touched = set()
    for statement in statements:
        if re.match(r"(input|output|inout|wire)\b", statement):
            kept.append(("declaration", statement))
            continue
        if statement.startswith("assign"):
            match = re.match(r"assign\s+(.*?)\s*=\s*(.*)$", statement, re.S)
            if not match:
                raise NetlistError(f"assign not understood: {statement[:80]}")
            touched.update(expression_bits(match.group(1), declared))
            touched.update(expression_bits(match.group(2), declared))
            kept.append(("assign", statement))
            continue
        instance = parse_instance(statement)
        if instance is None:
            raise NetlistError(f"statement not understood: {statement[:80]}")
        cell, name, connections = instance
        if cell in boxes:
            box_statements.append(instance)
            continue
        if re.sub(r"__[0-9a-f]+$", "", cell) in args.names:
            raise NetlistError(f"{name} is a {cell}, which the boxes file does not hold")
        for _, expression in connections:
            touched.update(expression_bits(expression, declared))
        kept.append(("instance", statement))

    found = {re.sub(r"__[0-9a-f]+$", "", cell) for cell, _, _ in box_statements}
    missing = sorted(set(args.names) - found)
    if missing:
        raise NetlistError(f"{args.top} holds no instance of {', '.join(missing)}")

    # Top-level ports that the unit's own logic does not use leave the cut netlist
    dropped = []
    for port in port_list:
        kind, bounds = declared[port]
        if not any(bit in touched for bit in range_bits(port, bounds)):
            dropped.append(port)
    clocks = [port for port in dropped if port in ("clk", "panel_clk")]
    if clocks:
        raise NetlistError(f"{args.top}: its own logic uses no {clocks[0]}, so it cannot be timed alone")
    dropped_set = set(dropped)

    # Sort each box pin bit into a port of its own, a top-level port, a constant or a plain wire
    record = {"top": args.top, "boxes": [], "ports": [], "dropped": [], "wires": []}
    new_ports = []
    assigns = []
    wires = {}
    for cell, name, connections in box_statements:
        pins = boxes[cell]
        entry = {"cell": cell, "name": name, "pins": []}
        for pin, expression in connections:
            if pin not in pins:
                raise NetlistError(f"box {cell} has no pin {pin}")
            direction, bounds = pins[pin]
            bits = expression_bits(expression, declared) if expression else []
            width = len(range_bits(pin, bounds))
            if bits and len(bits) != width:
                raise NetlistError(f"{name}.{pin}: {len(bits)} bits on a pin of {width}")
            if not bits:
                entry["pins"].append([pin, []])
                continue
            promoted = []
            for bit in bits:
                net, _ = bit
                is_port = net in declared and declared[net][0] in ("input", "output")
                if net == "'":
                    promoted.append(False)
                elif direction == "input":
                    promoted.append(bit in touched and not is_port)
                else:
                    promoted.append(bit in touched or (is_port and net not in dropped_set))
            count = sum(promoted)
            port = port_name(name, pin) if count else None
            if port is not None:
                if port in declared or port in new_ports:
                    raise NetlistError(f"port name {port} is taken")
                new_ports.append(port)
                kind = "output" if direction == "input" else "input"
                record["ports"].append([port, kind, count])
            references = []
            slot = count - 1
            for bit, is_promoted in zip(bits, promoted):
                if is_promoted:
                    target = f"{port}[{slot}]" if count > 1 else port
                    if direction == "input":
                        assigns.append(f"  assign {target} = {bit_text(bit)};")
                    else:
                        assigns.append(f"  assign {bit_text(bit)} = {target};")
                    references.append(["port", port, slot if count > 1 else None])
                    slot -= 1
                elif bit[0] == "'":
                    references.append(["constant", bit[1]])
                elif declared[bit[0]][0] in ("input", "output"):
                    references.append(["top", bit[0], bit[1]])
                else:
                    wires[bit[0]] = declared[bit[0]][1]
                    references.append(["wire", bit[0], bit[1]])
            entry["pins"].append([pin, references])
        record["boxes"].append(entry)
    for port in dropped:
        kind, bounds = declared[port]
        record["dropped"].append([port, kind, bounds])
    record["wires"] = [[name, bounds] for name, bounds in sorted(wires.items())]

    # Write the cut module in place of the original
    ports = [port for port in port_list if port not in dropped_set] + new_ports
    lines = [f"module {args.top}(" + ", ".join(ports) + ");"]
    for kind, statement in kept:
        if kind == "declaration":
            match = re.match(r"(input|output|inout)\b", statement)
            names = split_names(statement[match.end():]) if match else []
            if any(name in dropped_set for name in names):
                if len(names) > 1:
                    raise NetlistError(f"a declaration of several ports holds a removed one: {statement[:80]}")
                continue
        lines.append("  " + statement + (" ;" if re.search(r"\\\S+$", statement) else ";"))
    for port_entry in record["ports"]:
        port, kind, count = port_entry
        lines.append(declaration_text(kind, port, (count - 1, 0) if count > 1 else None))
    lines.extend(assigns)
    lines.append("endmodule")
    output = text[:start] + "\n".join(lines) + "\n" + text[end + len("endmodule"):]
    args.output.write_text(output)
    args.record.write_text(json.dumps(record, indent=1) + "\n")
    print(f"glue: {args.top}: {len(box_statements)} boxes cut, {len(new_ports)} ports added, "
          f"{len(dropped)} ports removed, {len(kept)} statements kept")
    return 0


def join(args):
    record = json.loads(args.record.read_text())
    top = record["top"]
    text = args.netlist.read_text()
    start, end = find_module(text, top)
    module_text = text[start:end]
    header_end = module_text.index(";")
    header = module_text[:header_end]
    body = module_text[header_end + 1:]

    added = {port for port, _, _ in record["ports"]}
    port_list = [name for name in split_names(header[header.index("(") + 1:]) if name not in added]
    missing = added - set(split_names(header[header.index("(") + 1:]))
    if missing:
        raise NetlistError(f"routed netlist lacks ports {sorted(missing)[:5]}")
    port_list += [port for port, _, _ in record["dropped"]]

    # Turn the added ports into wires
    found = set()

    def to_wire(match):
        names = split_names(match.group(3))
        if len(names) == 1 and names[0] in added:
            found.add(names[0])
            return f"{match.group(1)}wire {match.group(2) or ''}{match.group(3)};"
        return match.group(0)

    body = re.sub(r"(^|\n)[ \t]*(?:input|output)\s+(\[[^\]]*\]\s*)?([^;]*);", lambda m: to_wire(m), body)
    if found != added:
        raise NetlistError(f"ports not declared alone in the routed netlist: {sorted(added - found)[:5]}")

    wire_names = {}
    lines = []
    for port, kind, bounds in record["dropped"]:
        lines.append(declaration_text(kind, port, tuple(bounds) if bounds else None))
    for index, (name, bounds) in enumerate(record["wires"]):
        wire_names[name] = f"glue_wire_{index}"
        lines.append(declaration_text("wire", wire_names[name], tuple(bounds) if bounds else None))
    for entry in record["boxes"]:
        connections = []
        for pin, references in entry["pins"]:
            parts = []
            for reference in references:
                if reference[0] == "constant":
                    parts.append(f"1'b{reference[1]}")
                elif reference[0] == "wire":
                    parts.append(bit_text((wire_names[reference[1]], reference[2])))
                else:
                    parts.append(bit_text((reference[1], reference[2])))
            pin_text = pin if not pin.startswith("\\") else pin + " "
            value = "" if not parts else parts[0] if len(parts) == 1 else "{ " + ", ".join(parts) + " }"
            connections.append(f"    .{pin_text}({value})")
        lines.append(f"  {entry['cell']} {entry['name']} (\n" + ",\n".join(connections) + "\n  );")

    new_header = f"module {top} (" + ", ".join(port_list) + ")"
    output = text[:start] + new_header + ";" + body + "\n".join(lines) + "\n" + text[end:]
    args.output.write_text(output)
    print(f"glue: {top}: {len(record['boxes'])} boxes joined to the routed netlist")
    return 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    cut_parser = commands.add_parser("cut")
    cut_parser.add_argument("netlist", type=pathlib.Path)
    cut_parser.add_argument("boxes", type=pathlib.Path)
    cut_parser.add_argument("top")
    cut_parser.add_argument("output", type=pathlib.Path)
    cut_parser.add_argument("record", type=pathlib.Path)
    cut_parser.add_argument("names", nargs="+", help="modules kept as black boxes")
    join_parser = commands.add_parser("join")
    join_parser.add_argument("netlist", type=pathlib.Path)
    join_parser.add_argument("record", type=pathlib.Path)
    join_parser.add_argument("output", type=pathlib.Path)
    args = parser.parse_args()
    try:
        return cut(args) if args.command == "cut" else join(args)
    except NetlistError as error:
        print(f"glue: {error}", file=sys.stderr)
        return 1


if __name__ == "__main__":
    sys.exit(main())
