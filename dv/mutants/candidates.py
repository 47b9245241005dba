#!/usr/bin/env python3
"""Lists every unit RTL line that one operator of the fixed list can change, with its kind."""
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "mutants"))
from units import UNIT_TEST, unit_of  # noqa: E402

# Fixed operator list: pattern, replacement
OPERATORS = [
    ("eq-ne", r" == ", " != "),
    ("ne-eq", r" != ", " == "),
    ("and-or", r" && ", " || "),
    ("or-and", r" \|\| ", " && "),
    ("add-sub", r" \+ ", " - "),
    ("sub-add", r" - ", " + "),
    ("lt-gt", r" < ", " > "),
    ("gt-lt", r" > ", " < "),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|state|busy|full|empty|stall|hazard|grant|take|"
                     r"armed|created|pending|drain|flush|push|pop|en)\b|_valid|_ready|_en\b")
SKIP = re.compile(r"^\s*(//|localparam|parameter|typedef|import|module|endmodule|input|output|"
                  r"logic|function|endfunction|genvar|`)")


def lines_of(path):
    in_checks = False
    with open(path) as f:
        for number, text in enumerate(f, 1):
            if text.strip().startswith("`ifndef SYNTHESIS"):
                in_checks = True
            if in_checks:
                if text.strip().startswith("`endif"):
                    in_checks = False
                continue
            yield number, text.rstrip("\n")


def main():
    rtl = os.path.join(ROOT, "rtl")
    for name in sorted(os.listdir(rtl)):
        unit = unit_of(name)
        if unit is None:
            continue
        rel = f"rtl/{name}"
        for number, text in lines_of(os.path.join(rtl, name)):
            code = text.split("//")[0]
            if not code.strip() or SKIP.match(code) or "$" in code:
                continue
            kind = "control" if CONTROL.search(code) else "data"
            for op, pattern, repl in OPERATORS:
                match = re.search(pattern, code)
                if not match:
                    continue
                new = code[:match.start()] + repl + code[match.end():]
                print("\t".join([kind, rel, str(number), op, code.strip(), new.strip(),
                                 UNIT_TEST[unit]]))
                break


if __name__ == "__main__":
    main()
