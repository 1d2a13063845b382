#!/usr/bin/env python3
"""Line, branch and cover-point totals of the RTL from the simulator's coverage files."""
import argparse
import collections
import pathlib
import re
import sys

import run_tests

ROOT = pathlib.Path(__file__).resolve().parent.parent
LINE_LIMIT = 90.0
BRANCH_LIMIT = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)$")


def parse_point(text):
    fields = {}
    for item in text.split("\x01")[1:]:
        key, _, value = item.partition("\x02")
        fields[key] = value
    return fields


def source_lines(spec):
    for part in spec.split(","):
        first, _, last = part.partition("-")
        yield from range(int(first), int(last or first) + 1)


def read_exclusions(path):
    """Lines 'FILE:FIRST[-LAST] reason'; a line without a reason is an error."""
    exclusions = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        where, _, reason = line.partition(" ")
        name, _, span = where.rpartition(":")
        if not reason.strip() or not name or not span:
            sys.exit(f"error: {path}:{number}: an exclusion needs FILE:LINES and a reason")
        exclusions.append((name, set(source_lines(span)), reason.strip()))
    return exclusions


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclude", type=pathlib.Path, required=True)
    parser.add_argument("build", type=pathlib.Path)
    args = parser.parse_args()

    files = sorted(args.build.rglob("coverage*.dat"))
    if not files:
        print(f"FAIL no coverage files under {args.build}")
        return 1
    exclusions = read_exclusions(args.exclude)

    # points are merged by source position, so a line counts once it runs in
    # any instance of any build
    hits = collections.defaultdict(int)
    lines = {}
    for path in files:
        for raw in path.read_text(errors="replace").splitlines():
            match = POINT.match(raw)
            if not match:
                continue
            fields = parse_point(match.group(1))
            name = fields.get("f", "")
            name = str(pathlib.Path(name).resolve().relative_to(ROOT)) if name.startswith("/") else name
            if not name.startswith("rtl/"):
                continue
            kind = fields.get("t", "")
            key = (kind, name, fields.get("l"), fields.get("n"), fields.get("o"))
            hits[key] += int(match.group(2))
            if kind == "line" and "S" in fields:
                lines[key] = list(source_lines(fields["S"]))

    def excluded(name, line):
        return any(name == file and int(line) in span for file, span, _ in exclusions)

    line_hits = collections.defaultdict(int)
    branch_total = branch_hit = 0
    points = []
    missed_branches = []
    for key, count in hits.items():
        kind, name, line, _, what = key
        if kind == "line":
            for number in lines.get(key, [int(line)]):
                if not excluded(name, number):
                    line_hits[(name, number)] = max(line_hits[(name, number)], count)
        elif kind == "branch" and not excluded(name, line):
            branch_total += 1
            branch_hit += count > 0
            if count == 0:
                missed_branches.append(f"{name}:{line} {what}")
        elif kind == "user" and not excluded(name, line):
            points.append((name, int(line), count))

    per_file = collections.defaultdict(lambda: [0, 0])
    for (name, _), count in line_hits.items():
        per_file[name][0] += 1
        per_file[name][1] += count > 0
    line_total = sum(total for total, _ in per_file.values())
    line_hit = sum(hit for _, hit in per_file.values())
    if line_total == 0 or branch_total == 0:
        print("FAIL no RTL lines or branches in the coverage files")
        return 1

    print(f"{len(files)} coverage files, {len(exclusions)} exclusions")
    for name, (total, hit) in sorted(per_file.items(), key=lambda item: item[1][1] / item[1][0]):
        print(f"  {100.0 * hit / total:6.1f} %  {hit:5d}/{total:<5d} {name}")
    missed_points = [f"{name}:{line}" for name, line, count in sorted(points) if count == 0]
    line_rate = 100.0 * line_hit / line_total
    branch_rate = 100.0 * branch_hit / branch_total
    print(f"lines {line_hit}/{line_total} = {line_rate:.1f} %, branches {branch_hit}/{branch_total} = "
          f"{branch_rate:.1f} %, cover points {len(points) - len(missed_points)}/{len(points)}")
    for branch in sorted(missed_branches)[:40]:
        print(f"  branch never taken: {branch}")
    for point in missed_points:
        print(f"  cover point never hit: {point}")

    failures = []
    if line_rate < LINE_LIMIT:
        failures.append(f"line coverage {line_rate:.1f} % < {LINE_LIMIT} %")
    if branch_rate < BRANCH_LIMIT:
        failures.append(f"branch coverage {branch_rate:.1f} % < {BRANCH_LIMIT} %")
    if missed_points:
        failures.append(f"{len(missed_points)} cover points never hit")
    if not failures:
        print("PASS coverage")
        return 0
    known = "coverage" in run_tests.known_issues()
    for failure in failures:
        print(f"{'KNOWN FAIL' if known else 'FAIL'} {failure}")
    return 0 if known else 1


if __name__ == "__main__":
    sys.exit(main())
