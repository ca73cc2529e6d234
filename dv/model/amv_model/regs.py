"""Register map"""

import re
from pathlib import Path

INCLUDE_DIR = Path(__file__).resolve().parents[3] / "rtl" / "include"

_LOCALPARAM = re.compile(
    r"^\s*localparam\s+(?:integer\s+|\[\s*(\d+)\s*:\s*0\s*\]\s+)?(\w+)\s*=\s*([^;]+);")
_SIZED = re.compile(r"^(\d+)'([hdbo])([0-9a-fA-F_xXzZ]+)$")
_BASES = {"h": 16, "d": 10, "b": 2, "o": 8}


def parse_number(text):
    """Value of a Verilog integer literal such as 16'h0100, 31 or 32'h414D_5601."""
    text = text.strip()
    sized = _SIZED.match(text)
    if sized:
        return int(sized.group(3).replace("_", ""), _BASES[sized.group(2).lower()])
    return int(text.replace("_", ""), 10)


def read_localparams(path):
    """Return {name: value} for every localparam of an include file."""
    values = {}
    for line in Path(path).read_text().splitlines():
        line = line.split("//", 1)[0]
        match = _LOCALPARAM.match(line)
        if match:
            values[match.group(2)] = parse_number(match.group(3))
    return values


def registers(params=None):
    """Register offsets by name, AMV_REG_ prefix removed, in address order."""
    params = PARAMS if params is None else params
    offsets = {name[len("AMV_REG_"):]: value for name, value in params.items()
               if name.startswith("AMV_REG_")}
    return dict(sorted(offsets.items(), key=lambda item: (item[1], item[0])))


PARAMS = read_localparams(INCLUDE_DIR / "amv_regs.vh")
globals().update(PARAMS)
