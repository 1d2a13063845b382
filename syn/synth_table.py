#!/usr/bin/env python3
"""Write the table of the runs that make up the synthesis of a build by unit,
and fail on a negative slack by the layout estimate, a missing or stale
result, or figures that cannot be read.

Below the table every output port that misses its budget by ideal clocks is
listed with its arrival and the start of its latest path, and every run
whose latest output misses by the layout estimate. A run of a unit that is
timed in place, inside the top run, is judged on its slack alone. A run
that is taken in as a box must have no path from an input to an output.

A result is stale when a source file of its hierarchy, the constraints, the
synthesis script, the box model or the figures of one of its boxes are newer
than it. Each box is counted at the figures of its own run, once for each of
its instances in the netlist of the run that holds it. Units that a boxed
run builds in place are listed but counted only in that run."""

import argparse
import json
import re
import subprocess
import sys
from pathlib import Path

from box_model import sdc_budgets

SDC = "syn/mkb.sdc"
SOURCES = [SDC, "tools/synth.tcl"]
FILE_LIST = "rtl/mkb_{build}.f"


def sources(top, build):
    output = subprocess.run([sys.executable, "syn/rtl_deps.py", FILE_LIST.format(build=build), top],
                            check=True, capture_output=True, text=True).stdout
    return SOURCES + output.split()


def instances(netlist, boxes):
    counts = dict.fromkeys(boxes, 0)
    pattern = re.compile(r"^\s*(\w+)\s+\S+\s*\($")
    with open(netlist) as lines:
        for line in lines:
            match = pattern.match(line)
            if match and match.group(1) in counts:
                counts[match.group(1)] += 1
    return counts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--build", default="large")
    parser.add_argument("--run", action="append", required=True, metavar="MODULE=FOLDER")
    parser.add_argument("--boxes", action="append", default=[], metavar="MODULE=BOX,BOX")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    folders = dict(item.split("=", 1) for item in args.run)
    boxes = {name: [box for box in value.split(",") if box]
             for name, value in (item.split("=", 1) for item in args.boxes)}
    boxed = {box for names in boxes.values() for box in names}
    _, _, output_default, budgets = sdc_budgets(SDC)
    in_place = budgets["in_place_units"]
    errors = []
    figures = {}
    for name, folder in folders.items():
        path = Path(folder) / "figures.json"
        record = Path(folder) / "run.json"
        if not path.is_file() or not record.is_file():
            errors.append(f"{name}: no result ({path if not path.is_file() else record} is missing)")
            continue
        figures[name] = json.loads(path.read_text())
        result_time = min(path.stat().st_mtime, record.stat().st_mtime)
        inputs = sources(name, args.build)
        if name in boxes:
            inputs += ["syn/box_model.py"] + [str(Path(folders[box]) / "figures.json") for box in boxes[name]]
        newer = [item for item in inputs if not Path(item).exists() or Path(item).stat().st_mtime > result_time]
        if newer:
            errors.append(f"{name}: stale result, older than {', '.join(newer[:3])}")
        if figures[name]["slack_estimate"] < 0:
            errors.append(f"{name}: misses the clock by {-figures[name]['slack_estimate']:g} ps")
        if name in in_place:
            continue
        if figures[name]["output_slack"] is not None and figures[name]["output_slack"] < 0:
            errors.append(f"{name}: its latest output misses its budget by "
                          f"{-figures[name]['output_slack']:g} ps by the layout estimate")
        if name in boxed and figures[name]["through_paths"]:
            errors.append(f"{name}: refused as a box, path from an input to an output: "
                          f"{', '.join(figures[name]['through_paths'])}")

    # instances of each run, from the top down, a glue after every glue that holds it
    count = dict.fromkeys(folders, 0)
    count[args.top] = 1
    placed = {}
    order = [args.top]
    while len(order) < len(boxes.keys() | {args.top}):
        ready = [run for run in boxes if run not in order
                 and all(holder in order for holder, names in boxes.items() if run in names)]
        if not ready:
            raise SystemExit("error: the boxes of the glue runs form a loop")
        order += ready
    for name in order:
        if name not in figures:
            continue
        netlist = Path(folders[name]) / f"{name}.v"
        placed[name] = instances(netlist, boxes.get(name, []))
        for box, number in placed[name].items():
            if number == 0:
                errors.append(f"{name}: no instance of {box} in {netlist}")
            count[box] += number * count[name]

    rows = []
    total_cells = total_area = 0.0
    for name in folders:
        if name not in figures:
            rows.append((name, "-", "-", "-", "-", "-", "-", "-", "-", "missing"))
            continue
        run = figures[name]
        box_cells = sum(placed.get(name, {}).values())
        box_area = sum(number * figures[box]["area"] for box, number in placed.get(name, {}).items()
                       if box in figures)
        own_cells = run["cells"] - box_cells
        own_area = run["area"] - box_area
        total_cells += count[name] * own_cells
        total_area += count[name] * own_area
        where = "top" if name == args.top else "box" if name in boxed else "timed in place" if name in in_place \
            else "built in place"
        latest = "-" if run["output_arrival"] is None else f"{run['output_arrival']:.0f}"
        output_slack = "-" if run["output_slack"] is None else f"{run['output_slack']:+.0f}"
        instances_shown = str(count[name]) if args.top in figures else "-"
        rows.append((name, instances_shown, f"{own_cells:,}", f"{run['registers']:,}", f"{own_area:,.0f}",
                     f"{run['slack_estimate']:+g}", f"{run['slack_ideal']:+.0f}", latest, output_slack, where))

    header = ("Run", "Instances", "Cells", "Registers", "Area", "Slack, estimate", "Slack, ideal",
              "Latest output", "Output slack", "Counted as")
    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    lines = ["  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip()
             for row in [header] + rows]
    total = (f"total {total_cells:,.0f} cells, area {total_area:,.0f} um2, outside the boxes of each run, "
             f"each run counted once per instance" if args.top in figures
             else "no total and no instances, because the top run is missing")
    lines += ["", total,
              "cells, registers and area of a boxed run leave its boxes out; slack in ps; latest output is "
              "the latest arrival at an output port after the clock edge at the registers, and output slack "
              "that of the latest output against its budget, both by the layout estimate, in ps"]

    # outputs late by ideal clocks, arrival counted from the clock at the port
    late = []
    for name, run in figures.items():
        budget = budgets["block"] if name == args.top else budgets["output"].get(name, output_default)
        if name in in_place:
            budget = budgets["in_place"]
        for port, item in sorted(run.get("outputs", {}).items()):
            if item["slack_ideal"] < 0:
                late.append(f"{name} {port}: arrives at {budget - item['slack_ideal']:.0f} ps, budget "
                            f"{budget:.0f} ps, from {item['start']}")
    lines += ["", "outputs late by ideal clocks:"] + (late or ["none"])
    lines += [f"error: {error}" for error in errors]
    Path(args.output).write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
