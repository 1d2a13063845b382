#!/usr/bin/env python3
"""Draw the one-line RTL mutants into mutants.csv, reproducibly from SEED."""
import argparse
import csv
import hashlib
import json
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
# file list whose defines the value check elaborates with
BUILD_LIST = "rtl/mkb_test.f"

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


# value check of later draws: a mutant whose line gives the same value as
# before is refused, so that no row is a survivor by construction


def file_list(name, target, replacement):
    """Arguments of a slang file list, with one source file swapped."""
    arguments = []
    for token in (ROOT / name).read_text().split():
        if arguments and arguments[-1] == "-f":
            arguments[-1:] = file_list(token, target, replacement)
        elif token == target:
            arguments.append(str(replacement))
        else:
            arguments.append(token)
    return arguments


def elaborate(path, text, directory, must=True):
    """slang's tree of the module in path, elaborated from the given text."""
    top = re.search(r"^module\s+(\w+)", text, re.M).group(1)
    source = pathlib.Path(directory) / pathlib.Path(path).name
    source.write_text(text)
    tree = pathlib.Path(directory) / "tree.json"
    command = ["slang", "-q", "--top", top, "--ast-json", str(tree), "--ast-json-source-info",
               "--ast-json-scope", top] + file_list(BUILD_LIST, path, source)
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        if not must:
            return None, source.name
        raise SystemExit(f"error: slang could not elaborate {path}:\n{result.stderr}")
    return json.loads(tree.read_text()), source.name


PACKED = re.compile(r"^(?:logic|bit|reg)(\s+signed)?((?:\[-?\d+:-?\d+\])*)$")
INTEGERS = {"byte": 8, "shortint": 16, "int": 32, "integer": 32, "longint": 64}
LITERAL = re.compile(r"^(?:(\d+)')?(s)?([bodh])?(-?[0-9a-fA-F_]+)$")


def shape(kind):
    """Dimensions and signedness of a packed type, or None."""
    words = kind.replace(" unsigned", "").split()
    if not words:
        return None
    if words[0] in INTEGERS:
        return [(INTEGERS[words[0]] - 1, 0)], "unsigned" not in kind
    kind = " ".join(words)
    match = PACKED.match(kind)
    if not match:
        return None
    dims = [tuple(int(n) for n in d.split(":")) for d in re.findall(r"-?\d+:-?\d+", match.group(2))]
    return dims or [(0, 0)], bool(match.group(1))


def width(dims):
    total = 1
    for left, right in dims:
        total *= abs(left - right) + 1
    return total


def position(dims, index):
    """Place of an element of the first dimension, counted from the right."""
    left, right = dims[0]
    return index - right if left >= right else right - index


def literal(text, size):
    match = LITERAL.match(text)
    if not match:
        return None
    base = {"b": 2, "o": 8, "d": 10, "h": 16, None: 10}[match.group(3)]
    value = int(match.group(4).replace("_", ""), base) % (1 << size)
    return [("const", (value >> bit) & 1) for bit in range(size)]


def bits(node):
    """Bits of an expression, least significant first, or None if unknown.

    A bit is a constant or a bit of a named value, so two expressions that
    route the same bits (a cast, select or concatenation) compare equal."""
    found = routed(node)
    form = shape(node.get("type", ""))
    if found is None or form is None or len(found) != width(form[0]):
        return None
    return found


def routed(node):
    form = shape(node.get("type", ""))
    if form is None:
        return None
    dims, _ = form
    size = width(dims)
    kind = node.get("kind")
    if "constant" in node:
        return literal(node["constant"], size)
    if kind in ("IntegerLiteral", "UnbasedUnsizedIntegerLiteral"):
        return literal(node["value"], size)
    if kind == "NamedValue":
        name = re.sub(r"^\d+ ", "", node["symbol"])
        return [(name, bit) for bit in range(size)]
    if kind == "Conversion":
        inner = bits(node["operand"])
        inner_form = shape(node["operand"].get("type", ""))
        if inner is None or inner_form is None:
            return None
        fill = inner[-1] if inner_form[1] else ("const", 0)
        return (inner + [fill] * size)[:size]
    if kind == "Concatenation":
        parts = [bits(operand) for operand in node["operands"]]
        if any(part is None for part in parts):
            return None
        return [bit for part in reversed(parts) for bit in part]
    if kind in ("ElementSelect", "RangeSelect") and node.get("selectionKind", "Simple") == "Simple":
        if kind == "ElementSelect":
            index = literal(node["selector"].get("constant", "x"), 64)
            if index is None:
                return None
            first = last = sum(bit << place for place, (_, bit) in enumerate(index))
        else:
            ends = [node[side].get("constant") for side in ("left", "right")]
            if None in ends:
                return None
            first, last = (int(end) for end in ends)
        value_form = shape(node["value"].get("type", ""))
        if value_form is None:
            # A value of a named type is taken as one row of bits named by
            # their indices, which holds only where each index is one bit.
            if size != abs(first - last) + 1:
                return None
            name = json.dumps(strip(node["value"]), sort_keys=True)
            step = 1 if first >= last else -1
            return [(name, index) for index in range(last, first + step, step)]
        value = bits(node["value"])
        if value is None:
            return None
        value_dims = value_form[0]
        step = width(value_dims[1:])
        low = min(position(value_dims, first), position(value_dims, last))
        return value[low * step:low * step + size]
    return None


def strip(node):
    """Expression tree without source places and symbol addresses."""
    if isinstance(node, dict):
        return {key: strip(value) for key, value in node.items() if not key.startswith("source_")}
    if isinstance(node, list):
        return [strip(value) for value in node]
    if isinstance(node, str):
        return re.sub(r"^\d+ ", "", node)
    return node


def line_values(tree, name, number):
    """Each assignment and condition that starts on the line, as bits or a tree."""
    found = []

    def visit(node):
        if isinstance(node, list):
            for value in node:
                visit(value)
            return
        if not isinstance(node, dict):
            return
        here = (node.get("source_line_start") == number and
                pathlib.Path(node.get("source_file_start", "")).name == name)
        if here and node.get("kind") == "Assignment":
            right = bits(node["right"])
            found.append((strip(node["left"]), right if right is not None else strip(node["right"])))
            return
        if here and "conditions" in node:
            found.append(strip([condition["expr"] for condition in node["conditions"]]))
        for value in node.values():
            visit(value)

    visit(tree)
    return found


def effective(path, number, line, choices, directory):
    """Operators of the line whose result differs from the line."""
    text = (ROOT / path).read_text()
    lines = text.splitlines(keepends=True)
    tree, name = elaborate(path, text, directory)
    before = line_values(tree, name, number)
    if not before:
        # the test build does not elaborate the line, so no test can see it
        print(f"{path}:{number}: not elaborated at the test build")
        return {}
    kept = {}
    for operator, new in choices.items():
        if " ".join(new.split()) == " ".join(line.split()):
            continue
        lines_new = lines[:number - 1] + [new + "\n"] + lines[number:]
        # a mutant that does not elaborate cannot have the line's value
        tree, _ = elaborate(path, "".join(lines_new), directory, must=False)
        if tree is None or line_values(tree, name, number) != before:
            kept[operator] = new
    return kept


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
        # a line whose every operator gives the same value is dropped and
        # the draw repeated on the lines that are left
        while True:
            if not keys:
                raise SystemExit(f"error: no {kind} line is left to draw")
            key = shuf(keys, 1, f"{label}/{kind}", directory)[0]
            path, number = key.rsplit(":", 1)
            line = next(l for _, p, n, l in pool if p == path and n == int(number))
            choices = effective(path, int(number), line, dict(mutations(line)), directory)
            refused = sorted(set(dict(mutations(line))) - set(choices))
            if refused:
                print(f"{key}: refused {', '.join(refused)}, same value as the line")
            if choices:
                break
            keys.remove(key)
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
