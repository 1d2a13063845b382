#!/usr/bin/env python3
"""Cuts the black boxes out of a unit's netlist for the layout of its glue.

A bit that the glue drives into a box, or reads from a box, becomes a port
of the glue, so that every register and gate of the unit outside its parts
is placed and routed. A bit that passes between two boxes, from a box to an
output of the unit or from an input of the unit to a box touches no gate of
the glue, and the wrapper connects it directly rather than through two ports
of the layout. The wrapper puts the boxes back around the routed glue, so
that the equivalence check compares the whole unit with its parts as boxes.

usage: pnr_glue.py NETLIST BOXES TOP LIBERTY... -o GLUE WRAPPER
"""

import json
import re
import subprocess
import sys
import tempfile
from pathlib import Path


def run_yosys(script):
    subprocess.run(["yosys", "-q", "-p", script], check=True)


def clean(name):
    return re.sub(r"[^A-Za-z0-9_]", "_", name)


def escape(name):
    return name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name) else f"\\{name} "


def vector(width):
    return f"[{width - 1}:0] " if width > 1 else ""


def main():
    arguments = sys.argv[1:]
    split = arguments.index("-o")
    netlist, boxes_file, top, *libraries = arguments[:split]
    glue_file, wrapper_file = arguments[split + 1:]
    reads = "; ".join(f"read_liberty -lib {library}" for library in libraries)

    with tempfile.TemporaryDirectory() as folder:
        whole_json = Path(folder) / "whole.json"
        glue_json = Path(folder) / "glue.json"
        run_yosys(f"{reads}; read_verilog {boxes_file}; read_verilog {netlist}; "
                  f"hierarchy -top {top}; write_json {whole_json}")
        design = json.loads(whole_json.read_text())
        box_types = set(re.findall(r"^module\s+([A-Za-z0-9_$]+)",
                                   Path(boxes_file).read_text(), re.M))
        module = design["modules"][top]
        unit_ports = dict(module["ports"])

        # split the cells
        boxes = {}
        kept = {}
        for name, cell in module["cells"].items():
            if cell["type"] in box_types:
                directions = {pin: port["direction"]
                              for pin, port in design["modules"][cell["type"]]["ports"].items()}
                boxes[name] = {"type": cell["type"], "connections": cell["connections"],
                               "directions": directions}
            else:
                if "port_directions" not in cell:
                    raise SystemExit(f"error: cell {name} of {cell['type']} has no pin directions")
                kept[name] = cell
        if not boxes:
            raise SystemExit(f"error: no black box in {netlist}")

        # drivers and the bits that the glue reads
        drivers = {}
        for name, port in unit_ports.items():
            if port["direction"] == "input":
                for index, bit in enumerate(port["bits"]):
                    drivers[bit] = ("input", name, index)
        glue_reads = set()
        for cell in kept.values():
            for pin, bits in cell["connections"].items():
                if cell["port_directions"][pin] == "output":
                    for bit in bits:
                        drivers[bit] = ("glue",)
                else:
                    glue_reads.update(bits)
        for instance, box in boxes.items():
            for pin, bits in box["connections"].items():
                if box["directions"][pin] == "output":
                    for index, bit in enumerate(bits):
                        drivers[bit] = ("box", instance, pin, index)

        # Ports of the glue. A bit of the glue that several boxes read leaves
        # by one port, and an input of the unit enters only where the glue
        # reads it.
        glue_ports = {}
        exported = {}
        for name, port in unit_ports.items():
            if port["direction"] == "input":
                bits = [bit for bit in port["bits"] if bit in glue_reads]
                if bits:
                    glue_ports[name] = {"direction": "input", "bits": bits}

        def export(port, bits):
            fresh = []
            for bit in bits:
                if (isinstance(bit, int) and drivers.get(bit, ("glue",))[0] == "glue"
                        and bit not in exported):
                    exported[bit] = (port, len(fresh))
                    fresh.append(bit)
            if fresh:
                if port in glue_ports:
                    raise SystemExit(f"error: port {port} exists already")
                glue_ports[port] = {"direction": "output", "bits": fresh}

        for name, port in unit_ports.items():
            if port["direction"] == "output":
                export(name, port["bits"])
        for instance, box in boxes.items():
            for pin, bits in box["connections"].items():
                port = clean(f"box_{instance}__{pin}")
                if box["directions"][pin] == "input":
                    export(port, bits)
                else:
                    needed = [bit for bit in bits if bit in glue_reads]
                    if needed:
                        if port in glue_ports:
                            raise SystemExit(f"error: port {port} exists already")
                        glue_ports[port] = {"direction": "input", "bits": needed}

        module["ports"] = glue_ports
        for name, port in glue_ports.items():
            module["netnames"][name] = {"hide_name": 0, "bits": port["bits"], "attributes": {}}
        module["cells"] = kept
        glue_json.write_text(json.dumps({"modules": {top: module}}))
        run_yosys(f"{reads}; read_json {glue_json}; hierarchy -top {top}; "
                  f"write_verilog -noattr {glue_file}")

    write_wrapper(wrapper_file, top, unit_ports, glue_ports, boxes, drivers, exported)


def write_wrapper(path, top, unit_ports, glue_ports, boxes, drivers, exported):
    def unit_bit(name, index):
        return escape(name) + (f"[{index}]" if len(unit_ports[name]["bits"]) > 1 else "")

    def box_bit(instance, pin, index):
        return f"{clean('box_' + instance + '__' + pin)}[{index}]"

    def source(bit):
        if not isinstance(bit, int):
            return "1'bx" if bit == "x" else f"1'b{bit}"
        driver = drivers.get(bit, ("glue",))
        if driver[0] == "input":
            return unit_bit(driver[1], driver[2])
        if driver[0] == "box":
            return box_bit(*driver[1:])
        port, index = exported[bit]
        return f"glue_{clean(port)}[{index}]"

    lines = [f"module {top} ("]
    lines.append(",\n".join(f"    {escape(name)}" for name in unit_ports))
    lines.append(");")
    for name, port in unit_ports.items():
        lines.append(f"  {port['direction']} {vector(len(port['bits']))}{escape(name)};")
    for instance, box in boxes.items():
        for pin, bits in box["connections"].items():
            lines.append(f"  wire [{len(bits) - 1}:0] {clean('box_' + instance + '__' + pin)};")
    for name, port in glue_ports.items():
        lines.append(f"  wire [{len(port['bits']) - 1}:0] glue_{clean(name)};")

    # glue inputs, from the unit's inputs and the boxes
    for name, port in glue_ports.items():
        if port["direction"] == "input":
            for index, bit in enumerate(port["bits"]):
                lines.append(f"  assign glue_{clean(name)}[{index}] = {source(bit)};")

    # unit outputs and box inputs
    for name, port in unit_ports.items():
        if port["direction"] == "output":
            for index, bit in enumerate(port["bits"]):
                lines.append(f"  assign {unit_bit(name, index)} = {source(bit)};")
    for instance, box in boxes.items():
        for pin, bits in box["connections"].items():
            if box["directions"][pin] == "input":
                for index, bit in enumerate(bits):
                    lines.append(f"  assign {box_bit(instance, pin, index)} = {source(bit)};")

    glue_pins = [f"    .{escape(name)}(glue_{clean(name)})" for name in glue_ports]
    lines.append(f"  {top}_glue u_glue (")
    lines.append(",\n".join(glue_pins))
    lines.append("  );")

    for instance, box in boxes.items():
        connections = [f"    .{escape(pin)}({clean('box_' + instance + '__' + pin)})"
                       for pin in box["connections"]]
        lines.append(f"  {box['type']} {escape(instance)} (")
        lines.append(",\n".join(connections))
        lines.append("  );")
    lines.append("endmodule")
    Path(path).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
