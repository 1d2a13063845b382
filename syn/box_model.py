#!/usr/bin/env python3
"""Write a Liberty timing model of units that are taken into a larger
synthesis run as black boxes.

Each port of a box keeps the budget that the constraints give it, the share
of the cycle with which the module met the clock when it was synthesized
alone. An output leaves its budget after the clock, and an input is needed
its budget before the next edge. The budget of an output of a unit or part
holds the clock tree of its own run, so the top run, whose clock is ideal
up to the boxes, checks the wire and glue between two boxes against the
share of the cycle that their budgets leave. The budgets are read from the constraints,
and the area of each box from the figures of its own run, or as given where
that run was made elsewhere. A box whose own run has a path from an input to
an output is refused, because the model has no such path."""

import argparse
import fnmatch
import json
import re
from pathlib import Path


def sdc_budgets(path):
    """Period, default budgets and the budgets by module and port."""
    text = Path(path).read_text()
    period = float(re.search(r"^set clock_period (\S+)", text, re.M).group(1))
    shares = {name: float(share) * period for name, share in
              re.findall(r"^set (\w+) \[expr \{(\S+) \* \$clock_period\}\]", text, re.M)}
    budgets = {"block": shares["block_budget"], "in_place": shares["in_place_budget"]}
    budgets["in_place_units"] = re.search(r"^set in_place_units \[list ([^\]]*)\]", text, re.M).group(1).split()
    words = re.search(r"^set common_input_budgets \[list ([^\]]*)\]", text, re.M).group(1).replace("\\", " ").split()
    budgets["common_input"] = [(port, shares[name.lstrip("$")]) for port, name in zip(words[::2], words[1::2])]
    block = re.search(r"^set module_output_budgets \[dict create \\\n(.*?)\]$", text, re.M | re.S)
    words = block.group(1).replace("\\", " ").split()
    budgets["output"] = {design: shares[name.lstrip("$")] for design, name in zip(words[::2], words[1::2])}
    block = re.search(r"^set input_budgets \[dict create \\\n(.*?)\]\]$", text, re.M | re.S)
    budgets["input"] = {}
    for design, pairs in re.findall(r"(\w+) \[list ([^\]]*)", block.group(1)):
        words = pairs.replace("\\", " ").split()
        budgets["input"][design] = [(port, shares[name.lstrip("$")]) for port, name in zip(words[::2], words[1::2])]
    return period, shares["input_budget"], shares["output_budget"], budgets


def input_budget(budgets, default, design, port):
    """Budget of an input as the constraints set it, the last match winning."""
    budget = default
    pairs = [] if design == "mkb_top" else budgets["common_input"]
    for pattern, value in pairs + budgets["input"].get(design, []):
        if fnmatch.fnmatchcase(port, pattern + "*"):
            budget = value
    return budget


def box_figures(results_dir, build, name):
    for folder in (f"{name}-{build}-boxed", f"{name}-{build}"):
        figures = Path(results_dir) / folder / "figures.json"
        if figures.exists():
            return json.loads(figures.read_text()), figures
    raise SystemExit(f"error: no synthesis figures for {name} at the {build} build")


def bus_type(width):
    return f"bus_{width}"


def timing_group(direction, budget):
    if direction == "input":
        setup = budget / 1000.0
        return [
            "      timing () {",
            '        related_pin : "clk_i";',
            "        timing_type : setup_rising;",
            f'        rise_constraint (scalar) {{ values ("{setup:.4f}"); }}',
            f'        fall_constraint (scalar) {{ values ("{setup:.4f}"); }}',
            "      }",
            "      timing () {",
            '        related_pin : "clk_i";',
            "        timing_type : hold_rising;",
            '        rise_constraint (scalar) { values ("0.0000"); }',
            '        fall_constraint (scalar) { values ("0.0000"); }',
            "      }",
        ]
    delay = budget / 1000.0
    return [
        "      timing () {",
        '        related_pin : "clk_i";',
        "        timing_type : rising_edge;",
        f'        cell_rise (scalar) {{ values ("{delay:.4f}"); }}',
        f'        cell_fall (scalar) {{ values ("{delay:.4f}"); }}',
        '        rise_transition (scalar) { values ("0.0200"); }',
        '        fall_transition (scalar) { values ("0.0200"); }',
        "      }",
    ]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sdc", required=True, help="constraints of the design")
    parser.add_argument("--ports", required=True, help="port list of the units, as JSON")
    parser.add_argument("--results", required=True, help="folder of the synthesis results")
    parser.add_argument("--build", required=True)
    parser.add_argument("--box", action="append", required=True, help="module of a box")
    parser.add_argument("--area", action="append", default=[], metavar="MODULE=AREA",
                        help="area of a box whose own run is not in the results folder")
    parser.add_argument("--untimed", action="append", default=["rst_ni"],
                        help="inputs without a timing check")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    _, input_default, output_default, budgets = sdc_budgets(args.sdc)
    modules = json.load(open(args.ports))["modules"]
    given = dict(item.split("=") for item in args.area)
    boxes = []
    for name in args.box:
        if name in given:
            area = float(given[name])
            print(f"{name}: area {area:.1f} as given")
        else:
            figures, path = box_figures(args.results, args.build, name)
            if figures["through_paths"]:
                raise SystemExit(f"error: {name} is refused as a box, because its run has a path from an "
                                 f"input to an output, which the model has no arc for: "
                                 f"{', '.join(figures['through_paths'])}")
            area = figures["area"]
            print(f"{name}: area {area:.1f} from {path}")
        boxes.append((name, area))

    widths = sorted({len(port["bits"]) for name, _ in boxes
                     for port in modules[name]["ports"].values() if len(port["bits"]) > 1})
    lines = [
        "library (mkb_boxes) {",
        '  time_unit : "1ns";',
        '  voltage_unit : "1V";',
        '  current_unit : "1mA";',
        '  pulling_resistance_unit : "1kohm";',
        '  leakage_power_unit : "1nW";',
        "  capacitive_load_unit (1, ff);",
        "  nom_process : 1;",
        "  nom_voltage : 0.7;",
        "  nom_temperature : 25;",
    ]
    for width in widths:
        lines += [
            f"  type ({bus_type(width)}) {{",
            "    base_type : array;",
            "    data_type : bit;",
            f"    bit_width : {width};",
            f"    bit_from : {width - 1};",
            "    bit_to : 0;",
            "    downto : true;",
            "  }",
        ]

    for name, area in boxes:
        lines += [f"  cell ({name}) {{", f"    area : {area:.3f};", "    dont_touch : true;",
                  "    dont_use : true;"]
        for pin, port in modules[name]["ports"].items():
            direction = port["direction"]
            width = len(port["bits"])
            if width == 1:
                lines.append(f"    pin ({pin}) {{")
            else:
                lines += [f"    bus ({pin}) {{", f"      bus_type : {bus_type(width)};"]
            lines.append(f"      direction : {direction};")
            if pin == "clk_i":
                lines += ["      clock : true;", "      capacitance : 2.0;"]
            elif direction == "input":
                lines.append("      capacitance : 1.0;")
                if pin not in args.untimed:
                    budget = input_budget(budgets, input_default, name, pin)
                    lines += timing_group(direction, budget)
            else:
                lines.append("      max_capacitance : 500.0;")
                budget = budgets["output"].get(name, output_default)
                lines += timing_group(direction, budget)
            lines.append("    }")
        lines.append("  }")
    lines.append("}")
    with open(args.output, "w") as output:
        output.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
