#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the original module with Yosys."""
import argparse
import pathlib
import re
import subprocess
import sys
import tempfile

from run import TABLE, apply, copy_tree, load

DEPTH = 10
TIMEOUT = 3600


def sources(copy):
    listed = (copy / "rtl/mkb_common.f").read_text().split()
    defines = (copy / "rtl/mkb_test.f").read_text().split()
    files = [name for name in listed if name.endswith(".sv")]
    flags = [f"-D{item[len('+define+'):]}" for item in defines if item.startswith("+define+")]
    return files, flags


def design(folder, files, flags, top, name):
    paths = " ".join(str(folder / path) for path in files)
    return (f"read_slang {' '.join(flags)} -I {folder / 'rtl/common'} --top {top} "
            f"--ignore-assertions {paths}\n"
            f"prep -flatten -top {top}\nmemory_map\nasync2sync\nopt_clean\n"
            f"rename {top} {name}\ndesign -stash {name}\n")


def script(gold, gate, files, flags, top):
    # Identical cells of the two copies are merged first, which leaves the
    # induction little to prove. equiv_struct is not used because it pairs
    # cells with swapped inputs wrongly and then cannot prove the pair.
    return (design(gold, files, flags, top, "gold") + design(gate, files, flags, top, "gate") +
            "design -copy-from gold -as gold gold\ndesign -copy-from gate -as gate gate\n"
            "equiv_make gold gate equiv\nhierarchy -top equiv\nopt_merge\n"
            f"equiv_induct -seq {DEPTH}\nequiv_status -assert\n")


def prove(mutant, args):
    if args.work:
        pathlib.Path(args.work).mkdir(parents=True, exist_ok=True)
    work = pathlib.Path(tempfile.mkdtemp(prefix=f"equiv-{mutant['id']}-", dir=args.work))
    gold = work / "gold"
    gate = work / "gate"
    for folder in (gold, gate):
        folder.mkdir()
        copy_tree(args.source, folder)
    if apply(gate, mutant) is None:
        return "line gone", work
    files, flags = sources(gold)
    top = re.search(r"^module\s+(\w+)", (gold / mutant["file"]).read_text(), re.M).group(1)
    (work / "proof.ys").write_text(script(gold, gate, files, flags, top))
    try:
        code = subprocess.run(["yosys", "-q", "-l", "proof.log", "proof.ys"], cwd=work,
                              stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT,
                              timeout=args.timeout).returncode
    except subprocess.TimeoutExpired:
        return "time-out", work
    log = (work / "proof.log").read_text(errors="replace")
    proved = code == 0 and "Equivalence successfully proven!" in log
    return ("proved equivalent" if proved else "not proved"), work


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--source", help="folder to copy instead of the committed tree")
    parser.add_argument("--work", help="folder for the copies, outside the repository")
    parser.add_argument("--timeout", type=int, default=TIMEOUT, help="seconds per proof")
    args = parser.parse_args()

    mutants = {m["id"]: m for m in load(TABLE)}
    failed = 0
    for name in args.ids:
        verdict, work = prove(mutants[name], args)
        failed += verdict != "proved equivalent"
        print(f"{name:<6} {mutants[name]['file']:<36} {verdict}  {work}")
        sys.stdout.flush()
    print(f"{len(args.ids) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
