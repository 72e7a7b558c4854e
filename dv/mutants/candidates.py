#!/usr/bin/env python3
# ============================================================================
# candidates.py : RTL lines open to a one-line fault
# ============================================================================
"""Print FILE:LINE for every logic line of the given RTL files of one kind.

A control line decides a condition or drives a handshake, a state, an enable,
a pointer or a counter. Every other logic line is a data line. Declarations,
port connections, comments and block keywords are not candidates. With
--match WORD only lines whose code holds WORD are listed.
"""

import re
import sys
from pathlib import Path

SKIP_WORDS = {"module", "endmodule", "import", "input", "output", "inout", "parameter",
              "localparam", "typedef", "logic", "wire", "reg", "int", "genvar", "bit",
              "always_ff", "always_comb", "always_latch", "begin", "end", "endcase",
              "endgenerate", "unique", "priority", "for"}
SKIP_STARTS = (".", ")", "(", "}", "/*", "*", "`")
LOGIC = re.compile(r"<=|(?<![=!<>])=(?!=)|\bif\s*\(|\bcase\s*\(|^[\w:'.]+(\s*,\s*[\w:'.]+)*\s*:(?!:)")
CONTROL = re.compile(r"\bif\s*\(|\bcase\s*\(|\?|valid|ready|state|enable|_en\b|start|done|busy|"
                     r"load|push|pop|grant|count|ptr|first|last|req|ack|sel|write|read|rst|run")


def candidates(path):
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        code = line.split("//", 1)[0].strip()
        words = re.findall(r"\w+", code)
        if not code or code.startswith(SKIP_STARTS) or (words and words[0] in SKIP_WORDS) or \
                not LOGIC.search(code):
            continue
        if re.fullmatch(r"(end\s+)?else(\s+begin)?", code) or code.startswith("assign unused"):
            continue
        yield number, "control" if CONTROL.search(code) else "data"


def main():
    args = sys.argv[1:]
    match = None
    if len(args) >= 3 and args[1] == "--match":
        match = args[2]
        args = args[:1] + args[3:]
    if len(args) < 2 or args[0] not in ("control", "data"):
        sys.exit("usage: candidates.py control|data [--match WORD] FILE...")
    for path in args[1:]:
        lines = Path(path).read_text().splitlines()
        for number, kind in candidates(path):
            if kind == args[0] and (match is None or match in lines[number - 1].split("//", 1)[0]):
                print(f"{path}:{number}")


if __name__ == "__main__":
    main()
