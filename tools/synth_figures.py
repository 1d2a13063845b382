#!/usr/bin/env python3
"""Reads the figures of one synthesis run into figures.json beside them.

The run must have ended in pass, and every line of results.txt, the FLOW-040
note of the record, every path line of the top module's estimate and every
line of the output report must be understood, or no figures are written.

A path from an input port to an output port is taken from the estimate's
worst paths and from the worst path of every output bit by ideal clocks."""

import json
import re
import sys
from pathlib import Path

RESULT_LINES = {
    "cells": int,
    "registers": int,
    "area": float,
    "worst slack": float,
    "total negative slack": float,
    "cpu": None,
    "peak memory": None,
}
NOTE = re.compile(r"^(\d+) cells, (\d+) of them registers, area ([\d.]+); the clock of (\d+) ps is "
                  r"(met with|missed by) (\d+(?:\.\d+)?) ps")
MODULE = re.compile(r"^Module (\S+): period")
ENDPOINT = re.compile(r"^Endpoint ((\S+?)(?:\[\d+\])?), slack (\S+), from (\S+)$")
PATH = re.compile(r"^Path from (\S+) to (\S+): starts at (\S+), arrives at (\S+), is needed at (\S+), "
                  r"slack (\S+)$")


def fail(message):
    sys.exit(f"error: {message}")


def read_results(path):
    if not path.is_file():
        fail(f"{path} is missing")
    values = {}
    for line in path.read_text().splitlines():
        if line.startswith("#") or line.startswith("slacks are by ideal clocks"):
            continue
        for key, kind in RESULT_LINES.items():
            if line.startswith(key + " "):
                if kind is not None:
                    try:
                        values[key] = kind(line[len(key) + 1:])
                    except ValueError:
                        fail(f"{path}: line not understood: {line!r}")
                break
        else:
            fail(f"{path}: line not understood: {line!r}")
    absent = [key for key, kind in RESULT_LINES.items() if kind is not None and key not in values]
    if absent:
        fail(f"{path}: no {', '.join(absent)}")
    return values


def read_estimate(path, top):
    """Worst slack of a path that ends at an output port of the top module,
    the latest arrival at such a port after the clock edge at the registers,
    and the paths from an input port to an output port."""
    if not path.is_file():
        fail(f"{path} is missing")
    module = None
    output_slack = None
    output_arrival = None
    through = []
    for line in path.read_text().splitlines():
        heading = MODULE.match(line)
        if heading:
            module = heading.group(1)
            continue
        if not line.startswith("Path "):
            continue
        match = PATH.match(line)
        if not match:
            fail(f"{path}: line not understood: {line!r}")
        if module != top:
            continue
        start, end = match.group(1), match.group(2)
        slack = float(match.group(6))
        if "/" not in end:
            output_slack = slack if output_slack is None else min(output_slack, slack)
            if "/" not in start:
                through.append(f"{start} to {end}")
            else:
                arrival = float(match.group(4))
                output_arrival = arrival if output_arrival is None else max(output_arrival, arrival)
    if module is None:
        fail(f"{path}: no module")
    return output_slack, output_arrival, through


def read_outputs(path):
    """Worst slack by ideal clocks of each output port and the start of its
    path, from one line per output bit, and the bits whose worst path starts
    at an input port."""
    if not path.is_file():
        fail(f"{path} is missing")
    ports = {}
    through = []
    for line in path.read_text().splitlines():
        if not line.strip():
            continue
        match = ENDPOINT.match(line)
        if not match:
            fail(f"{path}: line not understood: {line!r}")
        bit, port, slack, start = match.group(1), match.group(2), float(match.group(3)), match.group(4)
        if port not in ports or slack < ports[port]["slack_ideal"]:
            ports[port] = {"slack_ideal": slack, "start": start}
        if "/" not in start:
            through.append(f"{start} to {bit}")
    return ports, through


def port_pairs(paths):
    """The first path of each pair of ports."""
    pairs = {}
    for path in paths:
        start, end = (re.sub(r"\[\d+\]$", "", name) for name in path.split(" to "))
        pairs.setdefault((start, end), path)
    return list(pairs.values())


def main():
    if len(sys.argv) != 3:
        fail("usage: synth_figures.py RUN_FOLDER TOP")
    folder, top = Path(sys.argv[1]), sys.argv[2]

    record_path = folder / "run.json"
    if not record_path.is_file():
        fail(f"{record_path} is missing")
    record = json.loads(record_path.read_text())
    if record.get("end") != "pass" or record.get("exit_code") != 0:
        fail(f"{record_path}: the run did not pass")
    note = NOTE.match(record.get("native", ""))
    if not note:
        fail(f"{record_path}: the layout estimate is not understood: {record.get('native')!r}")
    slack = float(note.group(6)) * (1 if note.group(5) == "met with" else -1)

    results = read_results(folder / "results.txt")
    if int(note.group(1)) != results["cells"]:
        fail(f"{folder}: the cells of the note and of results.txt differ")
    output_slack, output_arrival, through = read_estimate(folder / "estimate.txt", top)
    outputs, through_outputs = read_outputs(folder / "outputs.txt")
    through = port_pairs(through + through_outputs)

    figures = {
        "top": top,
        "cells": results["cells"],
        "registers": results["registers"],
        "area": results["area"],
        "period": int(note.group(4)),
        "slack_estimate": slack,
        "slack_ideal": results["worst slack"],
        "output_slack": output_slack,
        "output_arrival": output_arrival,
        "through_paths": through,
        "outputs": outputs,
        "wall_s": record["volatile"]["wall_s"],
        "peak_mb": record["volatile"]["peak_rss_mb"],
    }
    (folder / "figures.json").write_text(json.dumps(figures, indent=1) + "\n")
    print(f"{folder}: slack {slack:+g} ps, {results['cells']} cells, area {results['area']}")


if __name__ == "__main__":
    main()
