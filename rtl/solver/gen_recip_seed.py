#!/usr/bin/env python3
"""Write the reciprocal seed table amv_fp_recip_seed.v."""

import os
import sys

INDEX_W = 8
SEED_W = 12


def seed(index):
    # 2^12 over the midpoint of [1 + i/256, 1 + (i+1)/256), rounded to nearest
    den = (2 << INDEX_W) + 2 * index + 1
    num = 1 << (SEED_W + INDEX_W + 1)
    return (2 * num + den) // (2 * den)


def main():
    out = sys.argv[1] if len(sys.argv) > 1 else os.path.join(os.path.dirname(__file__),
                                                               "amv_fp_recip_seed.v")
    lines = [
        "// Reciprocal seed table",
        "module amv_fp_recip_seed (",
        f"    input  wire [{INDEX_W - 1}:0] index,",
        f"    output reg  [{SEED_W - 1}:0] seed",
        ");",
        "",
        "  always @(*) begin",
        "    case (index)",
    ]
    for index in range(1 << INDEX_W):
        lines.append(f"      {INDEX_W}'d{index}: seed = {SEED_W}'d{seed(index)};")
    lines += [
        "    endcase",
        "  end",
        "",
        "endmodule",
    ]
    with open(out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"wrote {out}")


if __name__ == "__main__":
    main()
