#!/usr/bin/env python3
"""Tell, for each port of a synthesized unit, whether a register of the unit
meets it directly.

An output is registered when every bit is driven by a register, a RAM macro
or a constant through buffers and inverters alone. An input is registered
when every bit reaches only data pins of registers or macros through buffers
and inverters. A port that a black box (a module of the design) meets in
the same way is marked box, and any other gate on the way counts as logic.
Prints one line per port: direction, width, kind and port name."""

import re
import sys
from collections import defaultdict

CELL = re.compile(r"^\s*(\S+)\s+(\S+)\s*\(\s*$")
PIN = re.compile(r"^\s*\.(\w+)\((.*?)\),?\s*$")
PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+);")
OUTPUT_PINS = {"Y", "Q", "QN", "CON", "SN", "H", "L"}
PASSING = ("BUF", "INV", "HB")


def bits(expression):
    expression = expression.strip()
    if expression.startswith("{"):
        return [bit for part in expression[1:-1].split(",") for bit in bits(part)]
    return [expression]


def kind_of(cell_type):
    if cell_type.startswith(("DFF", "SDF", "ASYNC_DFF")):
        return "register"
    if cell_type.startswith("fake"):
        return "macro"
    if cell_type.startswith("mkb_"):
        return "box"
    if cell_type.startswith("TIE"):
        return "constant"
    if cell_type.startswith(PASSING):
        return "passing"
    return "logic"


def main():
    netlist, top = sys.argv[1], sys.argv[2]
    ports = []
    driver = {}
    sinks = defaultdict(list)
    cells = {}
    cell_inputs = defaultdict(dict)
    cell_outputs = defaultdict(list)
    module = None
    cell = None
    with open(netlist) as lines:
        for line in lines:
            if line.startswith("module "):
                module = line.split()[1].split("(")[0]
                continue
            if module != top:
                continue
            port = PORT.match(line)
            if port:
                direction, high, low, name = port.groups()
                width = int(high) - int(low) + 1 if high else 1
                ports.append((direction, name, width, high is not None))
                continue
            match = CELL.match(line)
            if match:
                cell = match.group(2)
                cells[cell] = match.group(1)
                continue
            pin = PIN.match(line)
            if pin and cell:
                name, expression = pin.groups()
                for index, net in enumerate(reversed(bits(expression))):
                    box_output = cells[cell].startswith("mkb_") and name.endswith("_o")
                    if name in OUTPUT_PINS or name.endswith("_out") or box_output:
                        driver[net] = (cell, name)
                        cell_outputs[cell].append(net)
                    else:
                        sinks[net].append((cell, name))
                        cell_inputs[cell][name] = net

    input_nets = {f"{name}[{index}]" if bus else name
                  for direction, name, width, bus in ports if direction == "input" for index in range(width)}
    output_nets = {f"{name}[{index}]" if bus else name
                   for direction, name, width, bus in ports if direction == "output" for index in range(width)}

    def source(net, depth=0):
        if net in input_nets:
            return "through"
        if net.startswith("1'b"):
            return "constant"
        if net not in driver or depth > 8:
            return "logic"
        cell, _ = driver[net]
        kind = kind_of(cells[cell])
        if kind != "passing":
            return kind
        return source(cell_inputs[cell]["A"], depth + 1) if "A" in cell_inputs[cell] else "logic"

    def destination(net, depth=0):
        kinds = set()
        if net in output_nets:
            kinds.add("through")
        for cell, pin in sinks.get(net, []):
            kind = kind_of(cells[cell])
            if kind == "passing" and depth < 8:
                for other in cell_outputs[cell]:
                    kinds |= destination(other, depth + 1)
            elif kind == "register":
                kinds.add("register" if pin == "D" else "logic")
            elif kind in ("macro", "box"):
                kinds.add(kind)
            else:
                kinds.add("logic")
        return kinds

    for direction, name, width, bus in ports:
        if name == "clk_i":
            continue
        nets = [f"{name}[{index}]" if bus else name for index in range(width)]
        if direction == "output":
            kinds = {source(net) for net in nets}
        else:
            kinds = set()
            for net in nets:
                kinds |= destination(net)
        kinds.discard("constant")
        if not kinds:
            summary = "constant" if direction == "output" else "unused"
        elif kinds <= {"register", "macro"}:
            summary = "registered"
        elif kinds <= {"register", "macro", "box"}:
            summary = "box"
        elif "through" in kinds:
            summary = "through"
        else:
            summary = "logic"
        print(f"{direction} {width} {summary} {name}")


if __name__ == "__main__":
    main()
