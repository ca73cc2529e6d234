#!/usr/bin/env python3
"""Register header check: compares sw/amv_regs.h with the RTL includes and the
register map of doc/interface.rst, then writes the register table for the
testbench."""

import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
HEADER = ROOT / "sw" / "amv_regs.h"
INCLUDE = ROOT / "rtl" / "include" / "amv_regs.vh"
AXI_INCLUDE = ROOT / "rtl" / "include" / "amv_axi.vh"
SPEC = ROOT / "doc" / "interface.rst"

errors = []


def fail(message):
    errors.append(message)
    print(f"regs_header: MISMATCH {message}")


def parse_header():
    defines = {}
    for line in HEADER.read_text().splitlines():
        match = re.match(r"#define\s+(AMV_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$", line)
        if match:
            defines[match.group(1)] = int(match.group(2), 0)
    return defines


def parse_include(path=INCLUDE):
    params = {}
    for line in path.read_text().splitlines():
        match = re.match(r"localparam\s+(?:\[[^\]]*\]\s*|integer\s+)?(AMV_\w+)\s*=\s*([^;]+);", line)
        if not match:
            continue
        text = match.group(2).strip().replace("_", "")
        based = re.match(r"\d*'([hdb])([0-9A-Fa-f]+)$", text)
        if based:
            base = {"h": 16, "d": 10, "b": 2}[based.group(1)]
            params[match.group(1)] = int(based.group(2), base)
        elif re.match(r"\d+$", text):
            params[match.group(1)] = int(text)
    return params


def parse_spec():
    """Rows of the register map and counters tables: name -> (offset, access, reset)."""
    text = SPEC.read_text()
    rows = {}

    def section(title):
        start = text.index(title + "\n")
        body = text[start:]
        tables = re.split(r"\n(?==+  )", body, maxsplit=1)[1]
        lines = tables.splitlines()
        out = []
        rule = 0
        for line in lines:
            if line.startswith("="):
                rule += 1
                if rule == 3:
                    break
                continue
            if rule == 2:
                out.append(line)
        return out

    pending = None
    for line in section("Register map"):
        match = re.match(r"(0x[0-9A-Fa-f]+)\s+(?:``(\w+)``|(counters|program window))(?:\s+\.\.)?\s+(\S+)\s+(\S+)", line)
        if match:
            offset = int(match.group(1), 16)
            name = match.group(2) or match.group(3)
            access, reset = match.group(4), match.group(5)
            if name == "VIEW_K0":
                pending = (offset, access, reset)
                continue
            rows[name] = (offset, access, reset)
        elif pending and "VIEW_K8" in line:
            offset, access, reset = pending
            for view in range(9):
                rows[f"VIEW_K{view}"] = (offset + 4 * view, access, reset)
            pending = None
    for line in section("Counters"):
        match = re.match(r"(0x[0-9A-Fa-f]+)\s+``(\w+)``", line)
        if match:
            offset = int(match.group(1), 16)
            name = match.group(2)
            if name.startswith("SUM_"):
                rows[name + "_LO"] = (offset, "RO", "0")
                rows[name + "_HI"] = (offset + 4, "RO", "0")
            else:
                rows[name] = (offset, "RO", "0")
    return rows


def parse_clients():
    """Rows of the AXI client table: (number, read client, write client)."""
    rows = []
    lines = SPEC.read_text().splitlines()
    for index, line in enumerate(lines):
        if re.match(r"Number\s+Read client\s+Write client\s*$", line):
            for row in lines[index + 2:]:
                if row.startswith("="):
                    break
                match = re.match(r"(\d+)\s+(\S.*?)\s{2,}(\S.*?)\s*$", row)
                if not match:
                    fail(f"client table row not understood: {row!r}")
                    continue
                rows.append((int(match.group(1)), match.group(2), match.group(3)))
            break
    return rows


def client_constant(prefix, text):
    """Header name of a client in the table, 'Warp writer 0' -> AMV_WR_CLIENT_WARP_WRITER0."""
    return prefix + re.sub(r" (\d+)$", r"\1", text).upper().replace(" ", "_")


def reset_value(text):
    if text in ("\\-", "-"):
        return None
    if text == "build":
        return 0
    return int(text.replace("_", ""), 0)


def field_masks(defines, registers):
    """Writable or defined bits of each register, from its field masks."""
    masks = {name: 0 for name in registers}
    by_length = sorted(registers, key=len, reverse=True)
    for key, value in defines.items():
        if not key.endswith("_MASK"):
            continue
        stem = key[len("AMV_"):-len("_MASK")]
        shift_key = f"AMV_{stem}_SHIFT"
        if shift_key in defines and value:
            lowest = (value & -value).bit_length() - 1
            if lowest != defines[shift_key]:
                fail(f"{shift_key} is {defines[shift_key]}, its mask starts at bit {lowest}")
        if stem.startswith("IRQ_"):
            targets = ["IRQ_STATUS", "IRQ_ENABLE"]
        elif stem.startswith("VIEW_K_"):
            targets = [f"VIEW_K{view}" for view in range(9)]
        elif stem == "SUM_HI":
            targets = [name for name in registers if name.startswith("SUM_") and name.endswith("_HI")]
        else:
            owner = next((name for name in by_length if stem.startswith(name + "_")), None)
            targets = [owner] if owner else []
        for target in targets:
            masks[target] |= value
    for name in registers:
        if masks[name] == 0:
            masks[name] = 0xFFFFFFFF
    return masks


def main():
    out_dir = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "build/unit/regs_header")
    out_dir.mkdir(parents=True, exist_ok=True)

    defines = parse_header()
    params = parse_include()
    axi_params = parse_include(AXI_INCLUDE)
    spec = parse_spec()
    print(f"regs_header: {len(defines)} header defines, {len(params)} include values, "
          f"{len(spec)} registers in the specification")

    # Header offsets, with the view positions expanded
    header_regs = {key[len("AMV_REG_"):]: value for key, value in defines.items()
                   if key.startswith("AMV_REG_")}
    for view in range(1, defines.get("AMV_VIEW_K_COUNT", 9)):
        header_regs[f"VIEW_K{view}"] = header_regs["VIEW_K0"] + 4 * view

    # Specification against header
    for name, (offset, _, _) in spec.items():
        if name in ("counters", "program window"):
            continue
        if name not in header_regs:
            fail(f"{name} is in the specification but not in the header")
        elif header_regs[name] != offset:
            fail(f"{name} at 0x{offset:03X} in the specification, 0x{header_regs[name]:03X} in the header")
    for name in header_regs:
        if name not in spec:
            fail(f"{name} is in the header but not in the specification")

    # RTL include against header
    compared = 0
    for key, value in params.items():
        if key.startswith("AMV_REG_") and key not in ("AMV_REG_SHADOW_FIRST", "AMV_REG_SHADOW_LAST"):
            name = key[len("AMV_REG_"):]
            compared += 1
            if name not in header_regs:
                fail(f"{key} is in the RTL include but not in the header")
            elif header_regs[name] != value:
                fail(f"{key} is 0x{value:04X} in the RTL include, 0x{header_regs[name]:04X} in the header")
    pairs = {
        "AMV_ID_VALUE": "AMV_ID_VALUE",
        "AMV_PROG_BASE": "AMV_PROG_BASE",
        "AMV_PROG_LAST": "AMV_PROG_LAST",
        "AMV_DESC_DEPTH": "AMV_DESC_DEPTH",
        "AMV_SHADOW_WORDS": "AMV_SHADOW_WORDS",
        "AMV_BUILD_INLINE_BIT": "AMV_BUILD_INLINE_SHIFT",
        "AMV_CTRL_ENABLE_BIT": "AMV_CTRL_ENABLE_SHIFT",
        "AMV_CTRL_STOP_BIT": "AMV_CTRL_STOP_SHIFT",
        "AMV_COMMIT_PENDING_BIT": "AMV_COMMIT_PENDING_SHIFT",
        "AMV_STATUS_IDLE_BIT": "AMV_STATUS_IDLE_SHIFT",
        "AMV_STATUS_BUSY_BIT": "AMV_STATUS_BUSY_SHIFT",
        "AMV_STATUS_DESC_FULL_BIT": "AMV_STATUS_DESC_FULL_SHIFT",
        "AMV_STATUS_WARP_VALID_BIT": "AMV_STATUS_WARP_VALID_SHIFT",
        "AMV_DESC_FLUSH_BIT": "AMV_DESC_PUSH_FLUSH_SHIFT",
        "AMV_FMT_TOP_BOTTOM_BIT": "AMV_IN_FORMAT_TOP_BOTTOM_SHIFT",
        "AMV_FMT_HALF_RES_BIT": "AMV_IN_FORMAT_HALF_RES_SHIFT",
        "AMV_FMT_SMALL_ANA_BIT": "AMV_IN_FORMAT_SMALL_ANA_SHIFT",
    }
    for bit in ("FRAME_DONE", "SOLVE_FAIL", "DEADLINE", "TRUNCATED", "CONFIG_ERROR",
                "AXI_ERROR", "LATE", "UNDERRUN", "SCENE_CUT", "STOPPED", "AXI_ILLEGAL"):
        pairs[f"AMV_IRQ_{bit}_BIT"] = f"AMV_IRQ_{bit}_SHIFT"
    pairs["AMV_ERROR_INFO_ILLEGAL_CLIENT_LSB"] = "AMV_ERROR_INFO_ILLEGAL_CLIENT_SHIFT"
    for field in ("WRITE", "ALIGN", "LEN", "PAGE"):
        pairs[f"AMV_ERROR_INFO_ILLEGAL_{field}_BIT"] = f"AMV_ERROR_INFO_ILLEGAL_{field}_SHIFT"
    for code in ("VIEW_SIZE", "GRID_SIZE", "LATTICE", "PACKING", "DELAY", "PANEL_SIZE", "VIEW_COUNT", "ANTIALIAS"):
        pairs[f"AMV_CFG_{code}"] = f"AMV_CFG_{code}"
    for rtl_name, header_name in pairs.items():
        compared += 1
        if rtl_name not in params or header_name not in defines:
            fail(f"{rtl_name} or {header_name} is missing")
        elif params[rtl_name] != defines[header_name]:
            fail(f"{rtl_name} is {params[rtl_name]} in the RTL include, {defines[header_name]} in the header")
    print(f"regs_header: compared {compared} values between the RTL include and the header")

    # AXI client numbers: RTL include, header and the specification's client table
    client_pairs = {
        "AMV_RID_WARP_FETCH": "AMV_RD_CLIENT_WARP_FETCH",
        "AMV_RID_TEXTURE": "AMV_RD_CLIENT_TEXTURE",
        "AMV_RID_SOLVER0": "AMV_RD_CLIENT_SOLVER0",
        "AMV_RID_SOLVER1": "AMV_RD_CLIENT_SOLVER1",
        "AMV_RID_FEED_BINS": "AMV_RD_CLIENT_FEEDER_BINS",
        "AMV_RID_FEED_WARP": "AMV_RD_CLIENT_FEEDER_WARP",
        "AMV_RID_ANALYSIS": "AMV_RD_CLIENT_ANALYSIS",
        "AMV_WID_FRAME_WRITER": "AMV_WR_CLIENT_FRAME_WRITER",
        "AMV_WID_SOLVER0": "AMV_WR_CLIENT_SOLVER0",
        "AMV_WID_SOLVER1": "AMV_WR_CLIENT_SOLVER1",
        "AMV_WID_WARP0": "AMV_WR_CLIENT_WARP_WRITER0",
        "AMV_WID_WARP1": "AMV_WR_CLIENT_WARP_WRITER1",
        "AMV_WID_BINNER_L": "AMV_WR_CLIENT_LEFT_BINNER",
        "AMV_WID_BINNER_R": "AMV_WR_CLIENT_RIGHT_BINNER",
    }
    rtl_clients = [key for key in axi_params if re.match(r"AMV_[RW]ID_", key)]
    header_clients = [key for key in defines if re.match(r"AMV_(RD|WR)_CLIENT_", key)]
    for key in rtl_clients:
        if key not in client_pairs:
            fail(f"{key} is in the RTL include but has no header constant")
    for key in header_clients:
        if key not in client_pairs.values():
            fail(f"{key} is in the header but has no RTL client")
    for rtl_name, header_name in client_pairs.items():
        if rtl_name not in axi_params or header_name not in defines:
            fail(f"{rtl_name} or {header_name} is missing")
        elif axi_params[rtl_name] != defines[header_name]:
            fail(f"{rtl_name} is {axi_params[rtl_name]} in the RTL include, {defines[header_name]} in the header")
    for count_name, prefix in (("AMV_RD_CLIENTS", "AMV_RD_CLIENT_"), ("AMV_WR_CLIENTS", "AMV_WR_CLIENT_")):
        named = sum(1 for key in header_clients if key.startswith(prefix))
        if axi_params.get(count_name) != named:
            fail(f"{count_name} is {axi_params.get(count_name)} in the RTL include, the header names {named}")
    spec_clients = {}
    for number, read_client, write_client in parse_clients():
        for key in (client_constant("AMV_RD_CLIENT_", read_client),
                    client_constant("AMV_WR_CLIENT_", write_client)):
            if key in spec_clients:
                fail(f"{key} is given twice in the specification's client table")
            spec_clients[key] = number
    for key in sorted(set(spec_clients) | set(header_clients)):
        if key not in spec_clients:
            fail(f"{key} is in the header but not in the specification's client table")
        elif key not in defines:
            fail(f"{key} is in the specification's client table but not in the header")
        elif spec_clients[key] != defines[key]:
            fail(f"{key} is {spec_clients[key]} in the specification, {defines[key]} in the header")
    print(f"regs_header: compared {len(rtl_clients)} AXI client numbers between the RTL include, "
          f"the header and the specification's {len(spec_clients)} table entries")

    # Illegal-request fields of ERROR_INFO: header masks, RTL widths and the specification's field rows
    client_mask = defines.get("AMV_ERROR_INFO_ILLEGAL_CLIENT_MASK", 0)
    client_width = params.get("AMV_ERROR_INFO_ILLEGAL_CLIENT_W", 0)
    if client_mask >> defines.get("AMV_ERROR_INFO_ILLEGAL_CLIENT_SHIFT", 0) != (1 << client_width) - 1:
        fail(f"illegal client field is {client_width} bits in the RTL include, mask 0x{client_mask:08X} in the header")
    header_fields = {value for key, value in defines.items()
                     if key.startswith("AMV_ERROR_INFO_") and key.endswith("_MASK")}
    spec_fields = set()
    for line in SPEC.read_text().splitlines():
        match = re.match(r"``ERROR_INFO``\s+(\d+)(?::(\d+))?\s", line)
        if match:
            high = int(match.group(1))
            low = int(match.group(2)) if match.group(2) else high
            spec_fields.add(((1 << (high + 1)) - 1) & ~((1 << low) - 1))
    for mask in sorted(header_fields ^ spec_fields):
        fail(f"ERROR_INFO field 0x{mask:08X} is in only one of the header and the specification")
    info_width = params.get("AMV_ERROR_INFO_W", 0)
    if max(header_fields, default=0) >> info_width:
        fail(f"ERROR_INFO fields pass its width of {info_width} bits in the RTL include")
    print(f"regs_header: compared {len(spec_fields)} ERROR_INFO fields with the specification")

    # Register table for the testbench
    masks = field_masks(defines, header_regs)
    ordered = sorted(header_regs.items(), key=lambda item: item[1])
    lines = ["// Register offsets from the header", ""]
    for name, offset in ordered:
        lines.append(f"`define AMV_H_{name} 16'h{offset:04X}")
    lines.append(f"`define AMV_H_PROG_BASE 16'h{defines['AMV_PROG_BASE']:04X}")
    lines.append(f"`define AMV_H_PROG_LAST 16'h{defines['AMV_PROG_LAST']:04X}")
    lines.append(f"`define AMV_H_REG_COUNT {len(ordered)}")
    (out_dir / "regs_offsets.svh").write_text("\n".join(lines) + "\n")

    lines = ["// Register table from the header and the register map", ""]
    lines.append("task automatic load_table();")
    for index, (name, offset) in enumerate(ordered):
        _, access, reset = spec.get(name, (offset, "??", "0"))
        value = reset_value(reset)
        lines.append(f"  reg_table[{index}] = '{{name: \"{name}\", offset: 16'h{offset:04X}, "
                     f"access: \"{access}\", reset: 32'h{(value or 0):08X}, "
                     f"mask: 32'h{masks[name]:08X}}};")
    lines.append("endtask")
    (out_dir / "regs_table.svh").write_text("\n".join(lines) + "\n")
    print(f"regs_header: wrote {len(ordered)} registers to {out_dir / 'regs_table.svh'}")

    if errors:
        print(f"regs_header: {len(errors)} mismatches")
        return 1
    print("regs_header: header, RTL include and specification agree")
    return 0


if __name__ == "__main__":
    sys.exit(main())
