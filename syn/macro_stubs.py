#!/usr/bin/env python3
# ============================================================================
# macro_stubs.py : port-only modules of the PDK memory macros
# ============================================================================
"""Write a SystemVerilog module with ports and no body for every macro LEF.

The port lists are read from the LEF pins so that lint and elaboration see
the same pins as synthesis and layout. Power pins are left out.
"""

import re
import sys
from pathlib import Path

POWER_PINS = {"VDD", "VSS"}


def read_pins(lef_path):
    macro = None
    pins = {}
    pin = None
    definitions = False
    for line in lef_path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] in ("PROPERTYDEFINITIONS", "END") and words[-1] == "PROPERTYDEFINITIONS":
            definitions = words[0] == "PROPERTYDEFINITIONS"
        elif definitions:
            continue
        elif words[0] == "MACRO" and macro is None:
            macro = words[1]
        elif words[0] == "PIN":
            pin = words[1]
        elif words[0] == "DIRECTION" and pin is not None:
            match = re.fullmatch(r"(\w+)\[(\d+)\]", pin)
            name, bit = (match.group(1), int(match.group(2))) if match else (pin, None)
            if name not in POWER_PINS:
                direction, width = pins.get(name, (words[1].lower(), 0))
                pins[name] = (direction, max(width, 0 if bit is None else bit + 1))
        elif words[0] == "END" and len(words) > 1 and words[1] == pin:
            pin = None
    return macro, pins


def write_module(macro, pins):
    lines = [f"module {macro} ("]
    ports = []
    for name, (direction, width) in pins.items():
        kind = "output" if direction == "output" else "input "
        vector = f"[{width - 1}:0] " if width else ""
        ports.append(f"  {kind} logic {vector}{name}")
    lines.append(",\n".join(ports))
    lines.append(");\nendmodule\n")
    return "\n".join(lines)


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: macro_stubs.py OUTPUT.sv MACRO.lef...")
    text = [
        "// Port-only modules of the memory macros, written from their LEF files.",
        "// Stubs have no body, so their inputs are unread and outputs undriven,",
        "// and one file holds them all.",
        "/* verilator lint_off DECLFILENAME */",
        "/* verilator lint_off UNUSEDSIGNAL */",
        "/* verilator lint_off UNDRIVEN */",
        "",
    ]
    for lef in sorted(sys.argv[2:]):
        macro, pins = read_pins(Path(lef))
        if not macro or not pins:
            sys.exit(f"macro_stubs.py: no macro pins in {lef}")
        text.append(write_module(macro, pins))
    text.append("/* verilator lint_on UNDRIVEN */")
    text.append("/* verilator lint_on UNUSEDSIGNAL */")
    text.append("/* verilator lint_on DECLFILENAME */")
    Path(sys.argv[1]).write_text("\n".join(text) + "\n")


if __name__ == "__main__":
    main()
