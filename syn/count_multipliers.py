#!/usr/bin/env python3
"""Count the real multipliers of a design from a flat word-level reference
netlist: every $mul cell of which neither operand is a constant. Products by
a constant are built from shifts and adds and are counted apart."""

import argparse
import re
from collections import Counter
from pathlib import Path

CELL = re.compile(r"\\\$mul\s*#\((?P<params>.*?)\)\s*\S+\s*\((?P<ports>.*?)\);", re.S)
CONSTANT = re.compile(r"^\{?\s*(\d+'[sS]?[hHbBdD][0-9a-fA-FxXzZ_]+\s*,?\s*)+\}?$")


def port(ports, name):
    match = re.search(r"\." + name + r"\((.*?)\)\s*(,|$)", ports, re.S)
    return match.group(1).strip() if match else ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reference", nargs="+", help="reference netlists, one per module")
    args = parser.parse_args()
    for path in args.reference:
        real = Counter()
        constant = 0
        for cell in CELL.finditer(Path(path).read_text()):
            a = port(cell.group("ports"), "A")
            b = port(cell.group("ports"), "B")
            if CONSTANT.match(a) or CONSTANT.match(b):
                constant += 1
                continue
            widths = dict(re.findall(r"\.(A_WIDTH|B_WIDTH)\(32'd(\d+)\)", cell.group("params")))
            real[(int(widths["A_WIDTH"]), int(widths["B_WIDTH"]))] += 1
        total = sum(real.values())
        shapes = ", ".join(f"{count} of {a} x {b}" for (a, b), count in sorted(real.items()))
        print(f"{Path(path).stem}: {total} real multipliers ({shapes}); {constant} products by constants")


if __name__ == "__main__":
    main()
