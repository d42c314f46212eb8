# =============================================================================
# tdbs_table_text.py : shared text and rounding for the table generators
# =============================================================================
"""Helpers imported by the generators in rtl/gen."""

import math
from pathlib import Path

RTL = Path(__file__).resolve().parents[1]

# Each case arm of a table holds a nested case on the two low index bits.
# Yosys turns a flat case of constants into a ROM memory, which the ASAP7
# flow refuses above 4096 bits, and it leaves a switch with nested switches
# and fewer than eight values as logic.
GROUP_BITS = 2
GROUP = 1 << GROUP_BITS


def round_half_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


def clamp16(value):
    return max(-32768, min(32767, value))


def hex16(value):
    return f"16'h{value & 0xFFFF:04X}"


def banner(name, text):
    rule = "// " + "=" * 77
    return f"{rule}\n// {name} : {text}\n{rule}\n\n"


def case_table(index, index_width, output, values, default, indent="    "):
    """Return the lines of a case on index that sets output to values[index].

    values holds the right-hand sides as Verilog literals, default covers
    every index past the end of values.
    """
    high_width = index_width - GROUP_BITS
    lines = [f"{indent}// Nested on the two low bits, so Yosys keeps the table as logic\n",
             f"{indent}case ({index}[{index_width - 1}:{GROUP_BITS}])\n"]
    for high in range((len(values) + GROUP - 1) // GROUP):
        lines.append(f"{indent}  {high_width}'d{high}:\n")
        lines.append(f"{indent}  case ({index}[{GROUP_BITS - 1}:0])\n")
        for low in range(GROUP):
            entry = high * GROUP + low
            if entry < len(values):
                lines.append(f"{indent}    {GROUP_BITS}'d{low}: {output} = {values[entry]};\n")
        if len(values) - high * GROUP < GROUP:
            lines.append(f"{indent}    default: {output} = {default};\n")
        lines.append(f"{indent}  endcase\n")
    lines.append(f"{indent}  default: {output} = {default};\n")
    lines.append(f"{indent}endcase\n")
    return lines


def write(path, lines):
    (RTL / path).write_text("".join(lines))
