#!/usr/bin/env python3
"""Puts the routed glue of a unit back into its wrapper as one flat module.

The cells of the glue keep the names that synthesis gave them, without the
instance name of the glue in front, and the boxes keep theirs. The netlist of
synthesis has the same names, so that the equivalence check pairs registers
and macros by name rather than guessing a pairing from their behaviour, which
fails where registers are copies of one another.

usage: pnr_flat.py ROUTED WRAPPER BOXES TOP LIBERTY... -o NETLIST
"""

import json
import subprocess
import sys
import tempfile
from pathlib import Path

GLUE_INSTANCE = "u_glue"


def run_yosys(script):
    subprocess.run(["yosys", "-q", "-p", script], check=True)


def main():
    arguments = sys.argv[1:]
    split = arguments.index("-o")
    routed, wrapper, boxes_file, top, *libraries = arguments[:split]
    (output,) = arguments[split + 1:]
    reads = "; ".join(f"read_liberty -lib {library}" for library in libraries)

    with tempfile.TemporaryDirectory() as folder:
        flat_json = Path(folder) / "flat.json"
        renamed_json = Path(folder) / "renamed.json"
        run_yosys(f"{reads}; read_verilog {boxes_file}; read_verilog {routed}; "
                  f"rename {top} {top}_glue; read_verilog {wrapper}; "
                  f"hierarchy -top {top}; flatten -noscopeinfo; write_json {flat_json}")
        design = json.loads(flat_json.read_text())
        module = design["modules"][top]

        # the glue's cells under their own names
        prefix = GLUE_INSTANCE + "."
        cells = {}
        for name, cell in module["cells"].items():
            if name.startswith(prefix):
                name = name[len(prefix):]
            if name in cells:
                raise SystemExit(f"error: cell {name} of the glue clashes with the wrapper")
            cells[name] = cell
        module["cells"] = cells

        renamed_json.write_text(json.dumps(design))
        run_yosys(f"read_json {renamed_json}; hierarchy -top {top}; "
                  f"write_verilog -noattr {output}")


if __name__ == "__main__":
    main()
