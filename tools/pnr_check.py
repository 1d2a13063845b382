#!/usr/bin/env python3
"""Checks the layout of one unit, or prints the results of several."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class Missing(Exception):
    pass


def read_lines(path, keys, others=False):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    values = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) < 2:
            raise Missing(f"{path}: line not understood: {line!r}")
        key = " ".join(words[:-1])
        if key in values:
            raise Missing(f"{path}: {key} is given twice")
        values[key] = words[-1]
    unknown = [key for key in values if key not in keys]
    if unknown and not others:
        raise Missing(f"{path}: line not understood: {unknown[0]}")
    absent = [key for key in keys if key not in values]
    if absent:
        raise Missing(f"{path}: no {', '.join(absent)}")
    return values


def read_metric(path, key):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    metrics = json.loads(path.read_text())
    if key not in metrics:
        raise Missing(f"{path}: no {key}")
    return metrics[key]


def number(text, where):
    try:
        return float(text)
    except ValueError:
        raise Missing(f"{where}: {text!r} is no number") from None


def expand(name, width):
    return [name] if width is None else [f"{name}[{bit}]" for bit in range(width)]


def read_ports(path):
    """Inputs and outputs of the routed netlist, bit by bit, the clock left out."""
    if not path.is_file():
        raise Missing(f"{path} is missing")
    header = re.search(r"^module\s+\S+\s*\((.*?)\);(.*?)^\s*(?:wire|assign|\w+\s+\w+\s*\()",
                       path.read_text(), re.M | re.S)
    if header is None:
        raise Missing(f"{path}: no module header")
    ports = {"input": set(), "output": set()}
    for direction, msb, lsb, names in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?([^;]+);", header.group(2), re.M):
        width = abs(int(msb) - int(lsb)) + 1 if msb else None
        for name in names.split(","):
            ports[direction].update(expand(name.strip(), width))
    ports["input"].discard("clk_i")
    if not ports["input"] or not ports["output"]:
        raise Missing(f"{path}: no ports found")
    return ports


def read_constraints(path, ports):
    """Clock uncertainty and port minimum delays of the final constraints."""
    if not path.is_file():
        raise Missing(f"{path} is missing")
    text = path.read_text()
    uncertainty = dict(re.findall(r"^set_clock_uncertainty -(setup|hold) (\S+) ", text, re.M))
    delays = {}
    for kind, value, limit, port in re.findall(
            r"^set_(input|output)_delay (\S+) -clock \S+ \S+ -(min|max) .*\{([^}]+)\}\]$", text, re.M):
        delays[(kind, limit, port)] = float(value)
    for kind in ("input", "output"):
        for port in ports[kind]:
            for limit in ("min", "max"):
                if (kind, limit, port) not in delays:
                    raise Missing(f"{path}: no {limit} delay on {kind} {port}")
    return {
        "uncertainty_setup": float(uncertainty.get("setup", 0)),
        "uncertainty_hold": float(uncertainty.get("hold", 0)),
        "input_min": max(delays[("input", "min", port)] for port in ports["input"]),
        "output_min": max(delays[("output", "min", port)] for port in ports["output"]),
    }


def unit_results(folder):
    unit = folder.name
    logs = folder / "logs/asap7" / unit / "base"
    reports = folder / "reports/asap7" / unit / "base"

    steps = folder / "steps.txt"
    if not steps.is_file():
        raise Missing(f"{steps} is missing")
    status = {}
    for line in steps.read_text().splitlines():
        words = line.split()
        if len(words) != 3 or not all(word.isdigit() for word in words[1:]):
            raise Missing(f"{steps}: line not understood: {line!r}")
        if words[0] in status:
            raise Missing(f"{steps}: {words[0]} is given twice")
        status[words[0]] = (int(words[1]), int(words[2]))
    if "layout" not in status or "eqcheck" not in status:
        raise Missing(f"{steps}: a step is missing")

    size = read_lines(folder / "size.txt", ["build"], others=True)

    slack_keys = [f"{check} {corner}" for corner in CORNERS for check in ("setup", "hold")]
    signoff = read_lines(reports / "signoff.txt", slack_keys + ["wiring_faults"])
    slacks = {key: number(signoff[key], reports / "signoff.txt") for key in slack_keys}

    job = folder / "job.yaml"
    golden_x = re.search(r"^golden_x: (\w+)$", job.read_text(), re.M) if job.is_file() else None
    if golden_x is None:
        raise Missing(f"{job}: no golden_x")

    results = folder / "results/asap7" / unit / "base"
    constraints = read_constraints(results / "6_final.sdc", read_ports(results / "6_final.v"))

    report = logs / "6_report.json"
    cells = (read_metric(report, "finish__design__instance__count__stdcell")
             - read_metric(report, "finish__design__instance__count__class:tap_cell")
             + read_metric(report, "finish__design__instance__count__macros"))
    return {
        "unit": unit,
        "cells": cells,
        "macros": read_metric(report, "finish__design__instance__count__macros"),
        "area": read_metric(report, "finish__design__instance__area"),
        "utilization": read_metric(report, "finish__design__instance__utilization"),
        "slack": slacks,
        "constraints": constraints,
        "wiring_faults": int(number(signoff["wiring_faults"], reports / "signoff.txt")),
        "drc": read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors"),
        "layout_status": status["layout"][0],
        "layout_s": status["layout"][1],
        "eqcheck_status": status["eqcheck"][0],
        "eqcheck_s": status["eqcheck"][1],
        "golden_x": golden_x.group(1),
        "size": " ".join([size.pop("build")] + [f"{key}={value}" for key, value in size.items()]),
    }


def faults(result):
    found = []
    if result["layout_status"] != 0:
        found.append(f"flow exit {result['layout_status']}")
    for key, slack in result["slack"].items():
        if slack < 0:
            found.append(f"{key} slack {slack:+.1f} ps")
    constraints = result["constraints"]
    for check in ("setup", "hold"):
        if constraints[f"uncertainty_{check}"] <= 0:
            found.append(f"no {check} uncertainty")
    if constraints["output_min"] > -constraints["input_min"]:
        found.append(f"outputs held {-constraints['output_min']:.1f} ps, less than the input credit "
                     f"of {constraints['input_min']:.1f} ps")
    if result["wiring_faults"] != 0:
        found.append(f"{result['wiring_faults']} wiring faults")
    if result["drc"] != 0:
        found.append(f"{result['drc']} route DRC violations")
    if result["eqcheck_status"] != 0:
        found.append(f"equivalence exit {result['eqcheck_status']}")
    return found


def row(result):
    slack = result["slack"]
    constraints = result["constraints"]
    return (f"{result['unit']:<20} {result['cells']:>7} {result['area']:>9.1f} "
            f"{100 * result['utilization']:>5.1f} % "
            + " ".join(f"{slack[f'{check} {corner}']:>+7.1f}"
                       for corner in CORNERS for check in ("setup", "hold"))
            + f" {result['drc']:>4} {result['eqcheck_status']:>3} "
            f"{constraints['uncertainty_setup']:>4.0f} {constraints['uncertainty_hold']:>4.0f} "
            f"{constraints['input_min']:>+6.1f} {constraints['output_min']:>+7.1f} "
            f"{result['layout_s']:>6} {result['eqcheck_s']:>6}")


def main():
    folders = [Path(arg) for arg in sys.argv[1:]]
    print("unit                   cells      area  util   setup    hold   setup    hold  drc  eq"
          "  unc. unc.  input  output  layout     eq         build")
    print("                                  um2           WC      WC      BC      BC"
          "       exit setup hold    min     min    s      s")
    failed = False
    for folder in folders:
        try:
            result = unit_results(folder)
        except Missing as error:
            print(f"{folder.name:<20} error: {error}")
            failed = True
            continue
        (folder / "result.json").write_text(json.dumps(result, indent=1) + "\n")
        found = faults(result)
        verdict = "FAIL: " + "; ".join(found) if found else "pass"
        print(f"{row(result)}  {verdict:<4}  {result['size']}")
        failed |= bool(found)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
