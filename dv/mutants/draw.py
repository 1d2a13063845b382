#!/usr/bin/env python3
"""Draw the one-line RTL mutants into mutants.csv, reproducibly from SEED."""
import argparse
import csv
import hashlib
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
TABLE = pathlib.Path(__file__).resolve().parent / "mutants.csv"
SEED = "menkib-dsp mutants, first draw"
PER_CLASS = 15
UNIT_DIRS = ("rtl/front", "rtl/cpr", "rtl/back", "rtl/ctrl", "rtl/common")
NOTICE = "# deliberate test bugs: every row is a planted fault, applied only to a copy of the repository"
FIELDS = ["id", "file", "line", "unit", "class", "operator", "old", "new", "test"]

# unit and its own test, first match wins
UNITS = [
    (r"common/mkb_(cordic|phasor_rom)\.sv", "arith", "test-arith"),
    (r"common/mkb_(rsqrt|ram_1r1w)\.sv", "cpr", "test-cpr"),
    (r"common/mkb_ram_sp\.sv", "capture", "test-regs"),
    (r"common/", "common", "test-top-qpsk"),
    (r"front/mkb_eq_(adapt|delay_line)", "eq_adapt", "test-eq-adapt"),
    (r"front/mkb_(mimo_eq|eq_fir|adder_tree)", "mimo_eq", "test-eq-loop"),
    (r"front/mkb_(ingress|farrow|sum_tree)", "ingress", "test-top-qpsk"),
    (r"front/mkb_ted", "ted", "test-top-qpsk"),
    (r"front/mkb_(foe|nco|derotate)", "foe", "test-top-qpsk"),
    (r"cpr/", "cpr", "test-cpr"),
    (r"back/mkb_(frame|popcount)", "frame", "test-frame"),
    (r"back/mkb_slip", "slip", "test-frame"),
    (r"back/mkb_(gearbox|skid)", "gearbox", "test-gearbox"),
    (r"back/mkb_demap", "demap", "test-top-qpsk"),
    (r"ctrl/mkb_acq", "acq", "test-acq"),
    (r"ctrl/mkb_(regs|capture)", "regs", "test-regs"),
    (r"ctrl/mkb_(monitor|serial_divide)", "monitor", "test-monitor"),
]

SKIP = re.compile(
    r"^\s*($|//|`|module\b|endmodule|import\b|input\b|output\b|inout\b|parameter\b|localparam\b"
    r"|typedef\b|logic\b|wire\b|reg\b|bit\b|int\b|genvar\b|function\b|endfunction|initial\b"
    r"|begin\b|end\b|else\s*(begin)?\s*$|default\s*:\s*;|endcase|endgenerate|generate\b"
    r"|always|for\s*\(|[A-Za-z_]\w*_[te]\s+\w+\s*[;,=\[])")
ASSIGN = re.compile(r"^(\s*(?:assign\s+)?[\w.\[\]:+\-\s]+?\s*<?=\s*)(.+?)(;\s*(?://.*)?)$")
COND = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*\()(.+)(\)\s*(?:begin)?\s*(?://.*)?)$")
CONTROL_WORDS = set("""
    valid ready enable en start done busy state count counter cnt ptr pointer addr address rst ni
    reset srst lock locked flag hold load first last sel select mode clear stall wait timer
    timeout limit full empty fire strobe pulse tick req ack grant wr rd write read found hit miss
    seen restart freeze position blocks head tail tag meta mask ctrl push pop armed held
    boundary window switch framed open close complete active sticky
    """.split())

# fixed operator list, in order: name, applicable test, rewrite of the expression
NUMBER = re.compile(r"(?<![\w'.])(\d+)(?![\w'])|(\d*)'([dh])([0-9a-fA-F_]+)")


def bump(match):
    if match.group(1) is not None:
        return str(int(match.group(1)) + 1)
    base = 16 if match.group(3).lower() == "h" else 10
    value = int(match.group(4).replace("_", ""), base) + 1
    return f"{match.group(2)}'{match.group(3)}{value:x}" if base == 16 else \
        f"{match.group(2)}'d{value}"


def first_sub(pattern, repl, text):
    return re.sub(pattern, repl, text, count=1)


OPERATORS = [
    ("swap_add_sub", r"[\w\])]\s*\+\s*[\w(']", lambda e: first_sub(
        r"([\w\])]\s*)\+(\s*[\w('])", r"\1-\2", e) if "+:" not in e else None),
    ("swap_sub_add", r"[\w\])]\s*-\s*[\w(']", lambda e: first_sub(
        r"([\w\])]\s*)-(\s*[\w('])", r"\1+\2", e) if "-:" not in e else None),
    ("flip_less", r"[^<]<[^<=]", lambda e: first_sub(r"([^<])<([^<=])", r"\1<=\2", e)),
    ("flip_less_equal", r"[^<]<=", lambda e: first_sub(r"([^<])<=", r"\1<", e)),
    ("flip_greater", r"[^>]>[^>=]", lambda e: first_sub(r"([^>])>([^>=])", r"\1>=\2", e)),
    ("flip_greater_equal", r"[^>]>=", lambda e: first_sub(r"([^>])>=", r"\1>", e)),
    ("swap_eq_ne", r"==", lambda e: first_sub(r"==", "!=", e)),
    ("swap_ne_eq", r"!=", lambda e: first_sub(r"!=", "==", e)),
    ("swap_and_or", r"&&", lambda e: first_sub(r"&&", "||", e)),
    ("swap_or_and", r"\|\|", lambda e: first_sub(r"\|\|", "&&", e)),
    ("swap_bit_and_or", r"[\w\])]\s*&\s*[\w(!~]", lambda e: first_sub(
        r"([\w\])]\s*)&(\s*[\w(!~])", r"\1|\2", e)),
    ("swap_bit_or_and", r"[\w\])]\s*\|\s*[\w(!~]", lambda e: first_sub(
        r"([\w\])]\s*)\|(\s*[\w(!~])", r"\1&\2", e)),
    ("constant_plus_one", NUMBER.pattern, lambda e: NUMBER.sub(bump, e, count=1)),
    ("drop_term", r"\s(\+|-|&&|\|\||&|\|)\s+[\w.']+(\[[^\]]*\])?\s*$", lambda e: re.sub(
        r"\s(\+|-|&&|\|\||&|\|)\s+[\w.']+(\[[^\]]*\])?\s*$", "", e)),
    ("invert_condition", None, lambda e: f"!({e})"),
    ("stuck_at_zero", None, lambda e: "'0"),
]


def split(line):
    """Prefix, expression and suffix of a statement or condition line."""
    cond = COND.match(line)
    if cond:
        return cond.groups(), True
    assign = ASSIGN.match(line)
    if assign and not re.match(r"\s*(case|for|if)\b", line):
        return assign.groups(), False
    return None, False


def mutations(line):
    parts, is_cond = split(line)
    if not parts:
        return []
    head, expr, tail = parts
    found = []
    for name, pattern, rewrite in OPERATORS:
        if name == "invert_condition" and not is_cond:
            continue
        if name == "stuck_at_zero" and is_cond:
            continue
        if pattern and not re.search(pattern, expr):
            continue
        new = rewrite(expr)
        if new and new != expr:
            found.append((name, head + new + tail))
    return found


def unit_of(path):
    for pattern, unit, test in UNITS:
        if re.search(pattern, path):
            return unit, test
    raise SystemExit(f"error: {path} belongs to no unit")


def candidates():
    rows = []
    for folder in UNIT_DIRS:
        for path in sorted((ROOT / folder).glob("*.sv")):
            if path.name.endswith("_pkg.sv"):
                continue
            relative = path.relative_to(ROOT).as_posix()
            for number, line in enumerate(path.read_text().splitlines(), 1):
                if SKIP.match(line) or "MKB_ASSERT" in line or re.search(r"\$(display|error|fatal|finish|info|warning)", line) or "'{" in line:
                    continue
                if mutations(line):
                    words = set(re.split(r"[^a-z0-9]+", line.lower()))
                    logic_rhs = re.search(r"&&|\|\||==|!=|[^<]<[^<=]|>=|[^>]>[^>=]|=\s*!|1'b[01]\s*;", line)
                    control = words & CONTROL_WORDS or COND.match(line) or logic_rhs
                    kind = "control" if control else "datapath"
                    rows.append((kind, relative, number, line))
    return rows


def random_source(label, directory):
    """Byte stream for shuf, expanded from the seed string."""
    path = pathlib.Path(directory) / hashlib.sha256(label.encode()).hexdigest()[:16]
    block = bytearray()
    for counter in range(4096):
        block += hashlib.sha256(f"{SEED}/{label}/{counter}".encode()).digest()
    path.write_bytes(block)
    return path


def shuf(items, count, label, directory):
    source = random_source(label, directory)
    text = "".join(f"{item}\n" for item in items)
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"], input=text,
                         capture_output=True, text=True, check=True)
    return out.stdout.splitlines()


def add_row(pool, kind, label):
    """Append one row of the class to the table, drawn from lines it does not hold."""
    lines = TABLE.read_text().splitlines()
    reader = list(csv.reader(lines[1:]))
    taken = {(row[1], row[6]) for row in reader[1:]}
    numbers = [int(row[0][1:]) for row in reader[1:]]
    keys = [f"{path}:{number}" for k, path, number, line in pool
            if k == kind and (path, line) not in taken]
    with tempfile.TemporaryDirectory() as directory:
        key = shuf(keys, 1, f"{label}/{kind}", directory)[0]
        path, number = key.rsplit(":", 1)
        line = next(l for _, p, n, l in pool if p == path and n == int(number))
        choices = {name: new for name, new in mutations(line)}
        operator = shuf(list(choices), 1, f"{label}/operator/{key}", directory)[0]
    unit, test = unit_of(path)
    row = [f"m{max(numbers) + 1:02d}", path, number, unit, kind, operator, line, choices[operator], test]
    with TABLE.open("a", newline="") as out:
        csv.writer(out, lineterminator="\n").writerow(row)
    print(f"{row[0]} added: {path}:{number}")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", action="store_true", help="print the candidate lines only")
    parser.add_argument("--add", choices=("control", "datapath"),
                        help="later draw: add one row of this class to the existing table")
    parser.add_argument("--label", default="later draw", help="seed label of a later draw")
    args = parser.parse_args()

    pool = candidates()
    if args.list:
        for kind, path, number, line in pool:
            print(f"{kind:8} {path}:{number}: {line.strip()}")
        return 0
    if args.add:
        return add_row(pool, args.add, args.label)
    if TABLE.exists():
        raise SystemExit(f"error: {TABLE.name} exists; later draws only add rows")

    rows = []
    with tempfile.TemporaryDirectory() as directory:
        for kind in ("control", "datapath"):
            keys = [f"{path}:{number}" for k, path, number, _ in pool if k == kind]
            for key in shuf(keys, PER_CLASS, kind, directory):
                path, number = key.rsplit(":", 1)
                line = next(l for _, p, n, l in pool if p == path and n == int(number))
                choices = {name: new for name, new in mutations(line)}
                operator = shuf(list(choices), 1, f"operator/{key}", directory)[0]
                unit, test = unit_of(path)
                rows.append([None, path, number, unit, kind, operator, line, choices[operator], test])

    with TABLE.open("w", newline="") as out:
        out.write(NOTICE + "\n")
        writer = csv.writer(out, lineterminator="\n")
        writer.writerow(FIELDS)
        for index, row in enumerate(rows, 1):
            row[0] = f"m{index:02d}"
            writer.writerow(row)
    print(f"{len(rows)} mutants from {len(pool)} candidate lines written to {TABLE.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
