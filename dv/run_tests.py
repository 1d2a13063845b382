#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import pathlib
import re
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / "build"
HEADING_UNDERLINE = re.compile(r"^([=\-~^\"'`#*+])\1{2,}\s*$")


def known_issues():
    """Names in double backquotes on bullet lines of the README's Known issues section."""
    names = set()
    for readme in (ROOT / "README.rst", ROOT / "README.md"):
        if not readme.exists():
            continue
        lines = readme.read_text().splitlines()
        inside = False
        for number, line in enumerate(lines):
            title = line.strip().lstrip("#").strip()
            next_line = lines[number + 1] if number + 1 < len(lines) else ""
            is_heading = line.startswith("#") or (title and HEADING_UNDERLINE.match(next_line))
            if is_heading:
                inside = title.lower() == "known issues"
            elif inside and re.match(r"\s*[-*+]\s", line):
                names.update(re.findall(r"``([\w.-]+)``", line))
    return names


def make(target, out, timeout):
    """Exit code of make, or "timeout"."""
    process = subprocess.Popen(["make", "--no-print-directory", target], cwd=ROOT, stdout=out,
                               stderr=subprocess.STDOUT, start_new_session=True)
    try:
        return process.wait(timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return "timeout"


def has_target(target):
    return subprocess.run(["make", "--no-print-directory", "-n", target], cwd=ROOT,
                          stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL).returncode == 0


def run(test, timeout, build_timeout, build):
    log = build / test / "run.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    with log.open("w") as out:
        # a test's own model is built first, so the run's time limit covers the run alone
        code = 0
        if has_target(f"{test}-build"):
            code = make(f"{test}-build", out, build_timeout)
            out.flush()
        if code == 0:
            code = make(test, out, timeout)
    text = log.read_text(errors="replace")
    verdicts = re.findall(r"^(PASS|FAIL)\b", text, re.MULTILINE)
    passed = code == 0 and "PASS" in verdicts and "FAIL" not in verdicts
    return test, passed, code, time.monotonic() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--build", type=pathlib.Path, default=BUILD)
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    known = known_issues()
    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for test, ok, code, seconds, log in pool.map(lambda t: run(t, args.timeout, args.build_timeout, ROOT / args.build), args.tests):
            where = f"{test:<28} {seconds:7.1f} s  {log.relative_to(ROOT)}"
            if ok:
                passed += 1
                note = "  passes, so it can leave Known issues" if test in known else ""
                print(f"PASS        {where}{note}")
            elif test in known:
                known_failed += 1
                print(f"KNOWN FAIL  {where}  exit {code}, listed under Known issues")
            else:
                failed += 1
                print(f"FAIL        {where}  exit {code}, needs exit 0 and a PASS line")
                print("".join(log.read_text(errors="replace").splitlines(True)[-10:]), end="")
            sys.stdout.flush()

    if not args.tests:
        print("error: no tests are listed in dv/tests.mk")
    if known_failed:
        print(f"known failures: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 0 if args.tests and failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
