#!/usr/bin/env python3
"""Write a Liberty timing model of units that are taken into a larger
synthesis run as black boxes.

Each box input is needed at the maximum input delay of the constraints, the
port delay with which the unit met the clock when it was synthesized alone.
Each output leaves at the delay that the constraints give a register. The
period and both delays are read from the constraints, and the area of each
box from the results of its own run, or as given where that run was made
elsewhere."""

import argparse
import json
import re
from pathlib import Path


def sdc_figures(path):
    text = Path(path).read_text()
    period = float(re.search(r"^set clock_period (\S+)", text, re.M).group(1))
    input_share = float(re.search(r"^set input_max \[expr \{(\S+) \*", text, re.M).group(1))
    output_share = float(re.search(r"^set register_delay \[expr \{(\S+) \*", text, re.M).group(1))
    return period, input_share, output_share


def box_area(results_dir, build, name):
    for folder in (f"{name}-{build}", f"{name}-{build}-boxed"):
        results = Path(results_dir) / folder / "results.txt"
        if results.exists():
            match = re.search(r"^area (\S+)", results.read_text(), re.M)
            if match:
                return float(match.group(1)), results
    raise SystemExit(f"error: no synthesis result with an area for {name} at the {build} build")


def bus_type(width):
    return f"bus_{width}"


def timing_group(pin, direction, period_ns, input_share, output_share):
    if direction == "input":
        setup = period_ns * (1.0 - input_share)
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
    delay = period_ns * output_share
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

    period, input_share, output_share = sdc_figures(args.sdc)
    modules = json.load(open(args.ports))["modules"]
    period_ns = period / 1000.0
    given = dict(item.split("=") for item in args.area)
    boxes = []
    for name in args.box:
        if name in given:
            area = float(given[name])
            print(f"{name}: area {area:.1f} as given")
        else:
            area, results = box_area(args.results, args.build, name)
            print(f"{name}: area {area:.1f} from {results}")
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
                    lines += timing_group(pin, direction, period_ns, input_share, output_share)
            else:
                lines.append("      max_capacitance : 500.0;")
                lines += timing_group(pin, direction, period_ns, input_share, output_share)
            lines.append("    }")
        lines.append("  }")
    lines.append("}")
    with open(args.output, "w") as output:
        output.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
