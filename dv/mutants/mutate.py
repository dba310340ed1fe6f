#!/usr/bin/env python3
# ============================================================================
# mutate.py : draw, apply and run one-line RTL faults
# ============================================================================
"""Mutant table tool.

draw N [SEED [FILE[:FIRST-LAST]...]]: append N rows drawn with shuf from
          the unit RTL (or from the named files only, or from the named line
          ranges of a file, both ends included), half from control lines
apply ID DIR: write the mutated copy of the row's file into DIR (a tree copy)
list UNITS: print the row ids of the given units, waived and equivalent rows
          left out
rows UNITS: count the raw table lines of the given units less the waived and
          equivalent ones
waived:   print the waived and the equivalent rows with their reasons
status ID TEXT: set the status column of a row

A row whose fault no test can catch has the status "waived: REASON" or
"equivalent: REASON", the latter naming the make target of its equivalence
proof. Neither kind is run.
"""
import csv
import os
import re
import subprocess
import sys
import tempfile

TABLE = "dv/mutants/mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status"]

# Fixed operator list, tried in this order on a drawn line.
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("le-to-lt", r"<=(?=\s*[^=])", "<"),
    ("ge-to-gt", r">=", ">"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("bitand-to-bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor-to-bitand", r"(?<=\s)\|(?=\s)", "&"),
    ("drop-invert", r"!(?=[a-z(])", ""),
    ("drop-bitnot", r"~(?=[a-z(])", ""),
]

CONTROL = re.compile(r"\bif\s*\(|\bcase\b|valid|_en\b|_en_|ready|grant|busy|state|_req|ack")

# The left side of an assignment is never mutated, so "<=" as a nonblocking
# assignment is not taken for a comparison.
ASSIGN = re.compile(r"^\s*(assign\s+)?[A-Za-z_][\w\[\]:+\-*\s{},.']*?\s*(<=|=)(?!=)\s*")


NONBLOCKING = re.compile(r"(?:\)|\belse)\s*[A-Za-z_][\w\[\]:+\-*']*\s*<=(?!=)\s*")


def expression_start(body):
    match = ASSIGN.match(body)
    if match:
        return match.end()
    match = NONBLOCKING.search(body)
    return match.end() if match else 0


class TableError(Exception):
    pass


def left_out(status):
    """Waived and proved-equivalent rows are listed but never run."""
    return status.startswith(("waived", "equivalent"))


def read_table():
    """Rows of the table; any row that does not parse in full is an error."""
    if not os.path.exists(TABLE):
        raise TableError(f"{TABLE}: no such file")
    with open(TABLE, newline="") as handle:
        reader = csv.DictReader((l for l in handle if not l.startswith("#")), delimiter="\t")
        rows = list(reader)
        if reader.fieldnames != FIELDS:
            raise TableError(f"{TABLE}: header {reader.fieldnames}, expected {FIELDS}")
    seen = set()
    for number, row in enumerate(rows, 1):
        where = f"{TABLE}: row {number}"
        if None in row or any(value is None for value in row.values()):
            raise TableError(f"{where}: {len(FIELDS)} tab-separated fields expected")
        if not re.fullmatch(r"M\d+", row["id"]) or row["id"] in seen:
            raise TableError(f"{where}: bad or repeated id {row['id']!r}")
        seen.add(row["id"])
        if not row["line"].isdigit() or unit_of(row["file"]) != row["unit"]:
            raise TableError(f"{where} ({row['id']}): file, line and unit do not agree")
        if not row["test"].startswith("test-") or not row["status"] or not row["old"] or not row["new"]:
            raise TableError(f"{where} ({row['id']}): empty test, status or line text")
    if not rows:
        raise TableError(f"{TABLE}: no rows")
    return rows


def raw_rows(units):
    """Rows of the given units less the waived and equivalent ones, counted on
    the raw lines."""
    lines = [l.rstrip("\n") for l in open(TABLE) if l.strip() and not l.startswith("#")]
    count = 0
    for line in lines[1:]:
        fields = line.split("\t")
        if len(fields) > 1 and fields[1] in units and not left_out(fields[-1]):
            count += 1
    return count


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        handle.write("# Deliberate test bugs: each row is a one-line fault applied to a copy of the\n")
        handle.write("# RTL and run against the named test, which must fail. Generated rows come\n")
        handle.write("# from dv/mutants/mutate.py draw; the status column is filled by hand.\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def applies(operator, pattern, text):
    # A sum inside a replication count only changes a width.
    if operator in ("plus-to-minus", "minus-to-plus") and re.search(r"\{\s*\(", text):
        return False
    return re.search(pattern, text) is not None


def unit_of(path):
    match = re.match(r"rtl/units/asl_([a-z]+)", path)
    return match.group(1) if match else None


def parse_only(arguments):
    """File arguments of draw as {path: [(first, last), ...]}, with None for a
    whole file. An unknown file or a malformed range is an error."""
    only = {}
    for argument in arguments:
        match = re.fullmatch(r"(.+?)(?::(\d+)-(\d+))?", argument)
        path = match.group(1)
        if unit_of(path) is None or not os.path.isfile(path):
            raise TableError(f"draw: {path} is not a unit RTL file")
        if match.group(2) is None:
            only[path] = None
            continue
        first, last = int(match.group(2)), int(match.group(3))
        if first < 1 or last < first:
            raise TableError(f"draw: bad line range in {argument}")
        if only.get(path, []) is not None:
            only.setdefault(path, []).append((first, last))
    return only


def candidates(only=None):
    control, data = [], []
    files = sorted(f for f in os.listdir("rtl/units") if f.endswith(".v"))
    for name in files:
        path = os.path.join("rtl/units", name)
        if only and path not in only:
            continue
        ranges = only.get(path) if only else None
        for number, text in enumerate(open(path), 1):
            if ranges and not any(first <= number <= last for first, last in ranges):
                continue
            body = text.split("//")[0]
            stripped = body.strip()
            if not stripped or stripped.startswith(("input", "output", "wire", "reg", "localparam",
                                                    "parameter", "`include", "module", "genvar",
                                                    "integer", ".", "//", "for ", "for(")):
                continue
            # Loop headers and reset branches are left out: a loop bound
            # changes the structure, not the logic, and an inverted reset
            # is caught by any test.
            if re.search(r"\bif\s*\(\s*!\s*rst_n\s*\)", stripped):
                continue
            start = expression_start(body)
            for operator, pattern, replacement in OPERATORS:
                if applies(operator, pattern, body[start:]):
                    entry = f"{path}:{number}"
                    (control if CONTROL.search(body) else data).append(entry)
                    break
    return control, data


def shuf(entries, count, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 100000"], capture_output=True).stdout
    with tempfile.NamedTemporaryFile(prefix="asl_mutant_seed_") as handle:
        handle.write(source)
        handle.flush()
        out = subprocess.run(["shuf", "-n", str(count), f"--random-source={handle.name}"],
                             input="\n".join(entries), capture_output=True, text=True, check=True)
    return [l for l in out.stdout.splitlines() if l]


def make_row(ident, entry, kind, tests):
    path, number = entry.rsplit(":", 1)
    text = open(path).read().splitlines()[int(number) - 1]
    body = text.split("//")[0]
    start = expression_start(body)
    for operator, pattern, replacement in OPERATORS:
        if applies(operator, pattern, body[start:]):
            new = body[:start] + re.sub(pattern, replacement, body[start:], count=1) + text[len(body):]
            unit = unit_of(path)
            stem = os.path.basename(path)[len("asl_"):-len(".v")]
            return {"id": ident, "unit": unit, "file": path, "line": number, "class": kind,
                    "operator": operator, "old": text.strip(), "new": new.strip(),
                    "test": tests.get(stem, tests.get(unit, "")), "status": "not run"}
    return None


def load_tests():
    tests = {}
    for line in open("dv/mutants/tests.map"):
        if line.strip() and not line.startswith("#"):
            unit, target = line.split()
            tests[unit] = target
    return tests


def draw(count, seed, only=None):
    rows = read_table() if os.path.exists(TABLE) else []
    taken = {(r["file"], r["line"]) for r in rows}
    control, data = candidates(only)
    control = [e for e in control if tuple(e.rsplit(":", 1)) not in taken]
    data = [e for e in data if tuple(e.rsplit(":", 1)) not in taken]
    print(f"draw: {len(control)} control and {len(data)} data lines free to draw", file=sys.stderr)
    tests = load_tests()
    picked = [(e, "control") for e in shuf(control, count // 2, seed)]
    picked += [(e, "data") for e in shuf(data, count - count // 2, seed)]
    next_id = max([int(r["id"][1:]) for r in rows] + [0]) + 1
    for entry, kind in picked:
        row = make_row(f"M{next_id:02d}", entry, kind, tests)
        if row:
            rows.append(row)
            next_id += 1
    write_table(rows)


def apply(ident, tree):
    row = next(r for r in read_table() if r["id"] == ident)
    path = os.path.join(tree, row["file"])
    lines = open(path).read().split("\n")
    index = int(row["line"]) - 1
    if lines[index].strip() != row["old"]:
        matches = [i for i, l in enumerate(lines) if l.strip() == row["old"]]
        if len(matches) != 1:
            sys.exit(f"{ident}: line gone")
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    open(path, "w").write("\n".join(lines))


def main():
    command = sys.argv[1] if len(sys.argv) > 1 else ""
    if command == "draw":
        draw(int(sys.argv[2]), sys.argv[3] if len(sys.argv) > 3 else "asansol", parse_only(sys.argv[4:]))
    elif command == "apply":
        apply(sys.argv[2], sys.argv[3])
    elif command == "list":
        units = set(sys.argv[2:])
        if not units:
            raise TableError("no units given")
        ids = [r["id"] for r in read_table()
               if r["unit"] in units and not left_out(r["status"])]
        if not ids:
            raise TableError(f"no rows for units {' '.join(sorted(units))}")
        print(" ".join(ids))
    elif command == "rows":
        print(raw_rows(set(sys.argv[2:])))
    elif command == "waived":
        for r in read_table():
            if left_out(r["status"]):
                print(f"{r['id']} {r['status']}")
    elif command == "status":
        ident, text = sys.argv[2], " ".join(sys.argv[3:])
        rows = read_table()
        for r in rows:
            if r["id"] == ident:
                r["status"] = text
        write_table(rows)
    else:
        sys.exit(__doc__)


if __name__ == "__main__":
    try:
        main()
    except (TableError, OSError, ValueError) as error:
        sys.exit(f"mutate.py: {error}")
