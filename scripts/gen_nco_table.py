#!/usr/bin/env python3
"""Write rtl/common/amr_corr_sincos_table.sv, the first octant of the NCO."""

import math
import pathlib

PHASE_BITS = 12
INDEX_BITS = PHASE_BITS - 2
ENTRIES = (1 << (PHASE_BITS - 3)) + 1
SCALE = 1 << 15
OUT = pathlib.Path(__file__).resolve().parent.parent / "rtl" / "common" / "amr_corr_sincos_table.sv"


def rule(text):
    return "// " + "=" * 76 + "\n" + f"// {text}\n" + "// " + "=" * 76 + "\n"


def main():
    lines = [
        rule("amr_corr_sincos_table.sv : NCO octant table, written by scripts/gen_nco_table.py"),
        "module amr_corr_sincos_table (",
        f"    input  logic [{INDEX_BITS - 1:2d}:0] index,",
        "    output logic [15:0] cos_mag,",
        "    output logic [15:0] sin_mag",
        ");",
        "",
        "  // Entry i holds cos and sin of i x 2 pi / 4096 in units of 2^-15. The",
        "  // entry for pi / 4 is shared by both octants.",
        f"  localparam logic [31:0] TABLE[{ENTRIES}] = '{{",
    ]
    entries = []
    for i in range(ENTRIES):
        angle = i * 2 * math.pi / (1 << PHASE_BITS)
        c = round(math.cos(angle) * SCALE)
        s = round(math.sin(angle) * SCALE)
        entries.append(f"      {{16'd{c}, 16'd{s}}}")
    lines.append(",\n".join(entries))
    lines += [
        "  };",
        "",
        f"  assign {{cos_mag, sin_mag}} = index < {INDEX_BITS}'d{ENTRIES} ? TABLE[index] : '0;",
        "",
        "endmodule",
        "",
    ]
    OUT.write_text("\n".join(lines))


if __name__ == "__main__":
    main()
