#!/usr/bin/env python3
# =============================================================================
# regs_header_to_svh.py : register header constants as SystemVerilog defines
# =============================================================================
"""Turn every constant #define of the C register header into a `define.

Each name gets the prefix C_ so that it cannot collide with the RTL's own
macros. Function-like macros and non-numeric values are skipped. With
--check the output is compared with the existing file instead of written.
"""

import argparse
import re
import sys

DEFINE = re.compile(r"^\s*#define\s+(HW_L2_\w+)\s+(0[xX][0-9A-Fa-f]+|[0-9]+)[uU]?\s*(//.*)?$")
BANNER = "// " + "=" * 77


def convert(header_text, header_name):
    lines = [
        BANNER,
        "// hw_l2_regs_defs.svh : register header constants for the testbench",
        BANNER,
        f"// Generated from {header_name} by regs_header_to_svh.py",
        "",
        "`ifndef HW_L2_REGS_DEFS_SVH",
        "`define HW_L2_REGS_DEFS_SVH",
        "",
    ]
    count = 0
    for raw in header_text.splitlines():
        match = DEFINE.match(raw)
        if not match:
            continue
        name, value = match.group(1), match.group(2)
        number = int(value, 0)
        if number >= 1 << 32:
            sys.exit(f"{name}: value {value} does not fit 32 bits")
        lines.append(f"`define C_{name:<40} 32'h{number:08X}")
        count += 1
    lines += ["", "`endif", ""]
    if count == 0:
        sys.exit("no constant found in the header")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--header", default="include/hw_l2_regs.h")
    parser.add_argument("--output", default="dv/tb/ctrl/hw_l2_regs_defs.svh")
    parser.add_argument("--check", action="store_true", help="fail if the output is stale")
    args = parser.parse_args()

    with open(args.header) as handle:
        text = convert(handle.read(), "include/hw_l2_regs.h")

    if args.check:
        try:
            with open(args.output) as handle:
                current = handle.read()
        except FileNotFoundError:
            current = ""
        if current != text:
            sys.exit(f"{args.output} is stale, rerun {sys.argv[0]}")
        return

    with open(args.output, "w") as handle:
        handle.write(text)


if __name__ == "__main__":
    main()
