#!/usr/bin/env python3
"""Apply mutants from mutants.csv to copies of the repository and run each one's test."""
import argparse
import collections
import concurrent.futures
import csv
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
TABLE = pathlib.Path(__file__).resolve().parent / "mutants.csv"
EQUIVALENT = pathlib.Path(__file__).resolve().parent / "equivalent.csv"
WAIVED = pathlib.Path(__file__).resolve().parent / "waived.csv"
COUNTED = {"killed", "equivalent", "waived"}
# the requirements allow at most two waived survivors
WAIVER_LIMIT = 2

# build step of a test where it is not TEST-build
BUILD_STEPS = [
    (r"test-cpr$", "build/cpr_unit_4/Vtb_cpr"),
    (r"test-top-", "top-build"),
]


def load(table):
    lines = [line for line in table.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(lines))


def build_step(test):
    for pattern, step in BUILD_STEPS:
        if re.match(pattern, test):
            return step
    return f"{test}-build"


def copy_tree(source, target):
    """Committed tree by default, or a checked-out folder without its build output."""
    if source is None:
        archive = subprocess.run(["git", "-C", str(ROOT), "archive", "HEAD"], check=True,
                                 capture_output=True).stdout
        subprocess.run(["tar", "-x", "-C", str(target)], input=archive, check=True)
    else:
        subprocess.run(["rsync", "-a", "--exclude", "/build/", "--exclude", ".git/",
                        f"{source}/", f"{target}/"], check=True)


def make(copy, target, jobs, timeout, log):
    """Exit code of make, or None on time-out."""
    with log.open("a") as out:
        out.write(f"$ make {target}\n")
        out.flush()
        process = subprocess.Popen(["make", "--no-print-directory", f"JOBS={jobs}", target],
                                   cwd=copy, stdout=out, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            return process.wait(timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def apply(copy, mutant):
    """Line number the mutant went to, or None if its line is gone."""
    path = copy / mutant["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines(keepends=True)
    index = int(mutant["line"]) - 1
    if index >= len(lines) or lines[index].rstrip("\n") != mutant["old"]:
        # an edit above may have moved the line, so the copy nearest to its
        # recorded place is taken
        matches = [number for number, line in enumerate(lines) if line.rstrip("\n") == mutant["old"]]
        if not matches:
            return None
        index = min(matches, key=lambda number: abs(number - index))
    lines[index] = mutant["new"] + "\n"
    path.write_text("".join(lines))
    return index + 1


def run(mutant, args):
    start = time.monotonic()
    work = pathlib.Path(tempfile.mkdtemp(prefix=f"{mutant['id']}-", dir=args.work))
    copy = work / "tree"
    copy.mkdir()
    log = work / "run.log"
    copy_tree(args.source, copy)
    # verilator makes its output folder but not the parent, as the test runner does
    (copy / "build").mkdir()

    moved = ""
    line = None if mutant["id"] == "baseline" else apply(copy, mutant)
    if line and line != int(mutant["line"]):
        moved = f" (line moved to {line})"
    if mutant["id"] != "baseline" and not line:
        verdict = "line gone"
    else:
        code = make(copy, build_step(mutant["test"]), args.make_jobs, args.timeout, log)
        if code is None:
            verdict = "time-out"
        elif code != 0:
            verdict = "build error"
        else:
            mark = log.stat().st_size
            code = make(copy, mutant["test"], args.make_jobs, args.timeout, log)
            text = log.read_text(errors="replace")[mark:]
            verdicts = re.findall(r"^(PASS|FAIL)\b", text, re.MULTILINE)
            if code is None:
                verdict = "time-out"
            elif code == 0 and "PASS" in verdicts and "FAIL" not in verdicts:
                verdict = "survived"
                if mutant["id"] in proved_equivalent():
                    verdict = "equivalent"
                elif mutant["id"] in waived():
                    verdict = "waived"
            else:
                verdict = "killed"

    if not args.keep:
        shutil.rmtree(copy, ignore_errors=True)
    return mutant, verdict + moved, time.monotonic() - start, log


def ids_in(table):
    if not table.exists():
        return set()
    with table.open() as rows:
        return {row["id"] for row in csv.DictReader(line for line in rows if not line.startswith("#"))}


def proved_equivalent():
    """Survivors that the equivalence check proved equal to the design."""
    return ids_in(EQUIVALENT)


def waived():
    """Survivors waived with a written reason."""
    return ids_in(WAIVED)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="mutant ids, all of the selected units if none")
    parser.add_argument("--unit", action="append", default=[], help="run this unit's mutants")
    parser.add_argument("--baseline", action="store_true",
                        help="run each selected test once without a mutant")
    parser.add_argument("--source", help="folder to copy instead of the committed tree")
    parser.add_argument("--work", help="folder for the copies, outside the repository")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--make-jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1200, help="seconds per make step")
    parser.add_argument("--keep", action="store_true", help="keep the copies")
    parser.add_argument("--table", type=pathlib.Path, default=TABLE)
    args = parser.parse_args()

    mutants = load(args.table)
    if len(waived()) > WAIVER_LIMIT:
        print(f"error: {len(waived())} waived mutants, at most {WAIVER_LIMIT} are allowed")
        return 1
    known = {m["unit"] for m in mutants}
    unknown = set(args.unit) - known
    if unknown:
        print(f"error: no mutants for unit {', '.join(sorted(unknown))}")
        return 1
    chosen = [m for m in mutants if m["id"] in args.ids or m["unit"] in args.unit]
    if not args.ids and not args.unit:
        chosen = mutants
    missing = set(args.ids) - {m["id"] for m in mutants}
    if missing:
        print(f"error: no mutant {', '.join(sorted(missing))}")
        return 1
    if args.baseline:
        tests = sorted({m["test"] for m in chosen})
        chosen = [{"id": "baseline", "unit": "-", "test": test} for test in tests]
    if args.work:
        pathlib.Path(args.work).mkdir(parents=True, exist_ok=True)

    tally = collections.Counter()
    seconds = collections.Counter()
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for mutant, verdict, took, log in pool.map(lambda m: run(m, args), chosen):
            tally[verdict.split(" (")[0]] += 1
            seconds[mutant["unit"]] += took
            print(f"{mutant['id']:<9} {mutant['unit']:<9} {mutant['test']:<15} {verdict:<12} "
                  f"{took:7.1f} s  {log}")
            sys.stdout.flush()

    for unit, total in sorted(seconds.items()):
        print(f"time {unit:<9} {total:7.1f} s")
    others = ", ".join(f"{count} {name}" for name, count in sorted(tally.items())
                       if name not in ("killed", "survived", "equivalent", "waived"))
    if others:
        print(f"not killed and not run to a verdict: {others}")
    if args.baseline:
        good = tally["survived"]
        print(f"{good} passed, {len(chosen) - good} failed")
        return 0 if good == len(chosen) else 1
    passed = sum(tally[name] for name in COUNTED)
    print(f"{passed} passed, {len(chosen) - passed} failed")
    return 0 if passed == len(chosen) else 1


if __name__ == "__main__":
    sys.exit(main())
