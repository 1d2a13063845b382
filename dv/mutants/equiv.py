#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the original module with eqy."""
import argparse
import pathlib
import re
import subprocess
import sys
import tempfile

from run import ROOT, TABLE, apply, copy_tree, load

DEPTH = 10


def sources(copy):
    listed = (copy / "rtl/mkb_common.f").read_text().split()
    defines = (copy / "rtl/mkb_test.f").read_text().split()
    files = [name for name in listed if name.endswith(".sv")]
    flags = [f"-D{item[len('+define+'):]}" for item in defines if item.startswith("+define+")]
    return files, flags + ["-I", str(copy / "rtl/common")]


def design(folder, files, flags, top):
    paths = " ".join(str(folder / name) for name in files)
    return (f"read_slang {' '.join(flags)} --top {top} --ignore-assertions {paths}\n"
            f"prep -top {top}\nmemory_map\nopt_clean\n")


def prove(mutant, args):
    if args.work:
        pathlib.Path(args.work).mkdir(parents=True, exist_ok=True)
    work = pathlib.Path(tempfile.mkdtemp(prefix=f"eqy-{mutant['id']}-", dir=args.work))
    gold = work / "gold"
    gate = work / "gate"
    for folder in (gold, gate):
        folder.mkdir()
        copy_tree(args.source, folder)
    if apply(gate, mutant) is None:
        return "line gone", work
    files, flags = sources(gold)
    top = re.search(r"^module\s+(\w+)", (gold / mutant["file"]).read_text(), re.M).group(1)
    (work / "mutant.eqy").write_text(
        f"[gold]\n{design(gold, files, flags, top)}\n[gate]\n{design(gate, files, flags, top)}\n"
        f"[strategy sat]\nuse sat\ndepth {DEPTH}\n")
    with (work / "eqy.log").open("w") as log:
        code = subprocess.run(["eqy", "-f", "mutant.eqy"], cwd=work, stdout=log,
                              stderr=subprocess.STDOUT).returncode
    return ("proved equivalent" if code == 0 else "not proved"), work


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--source", help="folder to copy instead of the committed tree")
    parser.add_argument("--work", help="folder for the copies, outside the repository")
    args = parser.parse_args()

    mutants = {m["id"]: m for m in load(TABLE)}
    failed = 0
    for name in args.ids:
        verdict, work = prove(mutants[name], args)
        failed += verdict != "proved equivalent"
        print(f"{name:<6} {mutants[name]['file']:<36} {verdict}  {work}")
    print(f"{len(args.ids) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
