#!/usr/bin/env python3
# ============================================================================
# power_table.py : T3 power reports side by side
# ============================================================================
"""Print the T3 power figures of each load side by side.

usage: power_table.py LOAD=REPORT... TEST_LOG...
Each REPORT is the output of syn/power_map.py and syn/power_t3.tcl for one
load, and each TEST_LOG the T3 test log that wrote its activity. A missing
section, a line that does not parse or an absent annotation exits with
status 1.
"""

import math
import re
import sys

FLOAT = r"([-+]?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?)"
GROUP_RE = re.compile(rf"^(Sequential|Combinational|Clock|Macro|Pad|Total)\s+{FLOAT}\s+{FLOAT}\s+{FLOAT}\s+{FLOAT}\s")
INSTANCE_RE = re.compile(rf"^\s+{FLOAT}\s+{FLOAT}\s+{FLOAT}\s+{FLOAT}\s+(\S+)$")
CELLS_RE = re.compile(r"^cells: (\d+) leaf cells, (\d+) registers, (\d+) macros$")
MAP_RE = re.compile(r"^power_map: registers (\d+) of (\d+) mapped, ports (\d+) of (\d+), macros (\d+) with (\d+) pins mapped$")
ANNOTATION_RE = re.compile(r"^(\w+)\s+(\d+)$")
LOAD_RE = re.compile(r"^T3: (\d+) descriptors in (\d+) cycles at (\d+)% load")
WINDOW_RE = re.compile(r"^T3: activity window from cycle (\d+) to (\d+), (\d+) cycles")
FIGURE_RE = re.compile(r"^T3: (row reads per packet|flowlet writes per packet|selector use)\s+([\d.]+%?) .* (met|missed)")


class ReportError(Exception):
    pass


def section(lines, start, end):
    try:
        first = lines.index(start)
        last = lines.index(end, first)
    except ValueError:
        raise ReportError(f"no section from '{start}' to '{end}'")
    return lines[first + 1 : last]


def read_report(path):
    lines = open(path).read().splitlines()
    found = {}
    maps = [m for m in map(MAP_RE.match, lines) if m]
    cells = [m for m in map(CELLS_RE.match, lines) if m]
    if len(maps) != 1 or len(cells) != 1:
        raise ReportError("no power_map summary or cell count line")
    found["map"] = [int(value) for value in maps[0].groups()]
    found["cells"] = [int(value) for value in cells[0].groups()]

    annotation = {}
    for line in section(lines, "annotation:", "power:"):
        match = ANNOTATION_RE.match(line.strip())
        if not match:
            raise ReportError(f"unparsed annotation line '{line}'")
        annotation[match.group(1)] = int(match.group(2))
    if annotation.get("saif", 0) == 0:
        raise ReportError("no pin annotated from the activity file")
    found["annotation"] = annotation

    groups = {}
    for line in section(lines, "power:", "macro power:"):
        match = GROUP_RE.match(line)
        if match:
            groups[match.group(1)] = [float(value) for value in match.groups()[1:]]
    for name in ("Sequential", "Combinational", "Clock", "Macro", "Total"):
        if name not in groups:
            raise ReportError(f"no {name} row in the power table")
    found["groups"] = groups

    macros = []
    for line in section(lines, "macro power:", "end of report"):
        match = INSTANCE_RE.match(line)
        if match:
            macros.append([float(value) for value in match.groups()[:4]])
    if len(macros) != found["cells"][2]:
        raise ReportError(f"{len(macros)} macro rows for {found['cells'][2]} macros")
    found["macros"] = [sum(row[i] for row in macros) for i in range(4)]
    return found


def read_log(path):
    lines = open(path).read().splitlines()
    loads = [m for m in map(LOAD_RE.match, lines) if m]
    windows = [m for m in map(WINDOW_RE.match, lines) if m]
    if len(loads) != 1 or len(windows) != 1 or "TEST PASS" not in " ".join(lines):
        raise ReportError(f"{path}: no load, window or pass line")
    figures = {m.group(1): (m.group(2), m.group(3)) for m in map(FIGURE_RE.match, lines) if m}
    if len(figures) != 3:
        raise ReportError(f"{path}: {len(figures)} of 3 T3 figures found")
    return int(loads[0].group(3)), [int(value) for value in windows[0].groups()], figures


# OpenSTA prints three significant digits, and the table keeps to them.
def milliwatts(value):
    value *= 1e3
    if value == 0:
        return "0"
    decimals = max(0, 2 - math.floor(math.log10(abs(value))))
    return f"{value:.{decimals}f}"


def main():
    pairs = [arg.split("=", 1) for arg in sys.argv[1:] if "=" in arg]
    logs = [arg for arg in sys.argv[1:] if "=" not in arg]
    if not pairs or len(pairs) != len(logs):
        print(__doc__, file=sys.stderr)
        return 1
    columns = []
    try:
        for (load, report), log in zip(pairs, logs):
            found = read_report(report)
            log_load, window, figures = read_log(log)
            if log_load != int(load):
                raise ReportError(f"{log} ran at {log_load}% load, expected {load}%")
            columns.append((int(load), found, window, figures))
    except (OSError, ReportError) as error:
        print(f"power_table: {error}", file=sys.stderr)
        return 1

    rows = []
    rows.append(("Activity window, cycles", [f"{c[2][2]:,}" for c in columns]))
    for name in ("row reads per packet", "flowlet writes per packet", "selector use"):
        rows.append((f"T3 {name}", [f"{c[3][name][0]} {c[3][name][1]}" for c in columns]))
    rows.append(("Total power, mW", [milliwatts(c[1]["groups"]["Total"][3]) for c in columns]))
    for index, name in enumerate(("internal", "switching", "leakage")):
        rows.append((f"  {name}", [milliwatts(c[1]["groups"]["Total"][index]) for c in columns]))
    for name in ("Sequential", "Combinational", "Clock"):
        rows.append((f"{name}, mW", [milliwatts(c[1]["groups"][name][3]) for c in columns]))
    rows.append((f"RAM macros ({columns[0][1]['cells'][2]}), mW", [milliwatts(c[1]["macros"][3]) for c in columns]))
    for index, name in enumerate(("internal", "switching", "leakage")):
        rows.append((f"  {name}", [milliwatts(c[1]["macros"][index]) for c in columns]))

    def share(part, whole):
        return f"{part:,} of {whole:,} ({100.0 * part / whole:.1f}%)" if whole else "0 of 0"

    rows.append(("Registers from RTL activity", [share(c[1]["map"][0], c[1]["map"][1]) for c in columns]))
    rows.append(("Macro pins from RTL activity", [f"{c[1]['map'][5]:,}" for c in columns]))
    for column in columns:
        annotation = column[1]["annotation"]
        column[1]["pins"] = sum(annotation.values())
    rows.append(("Pins annotated (OpenSTA)", [share(c[1]["annotation"]["saif"], c[1]["pins"]) for c in columns]))
    rows.append(("Leaf cells", [f"{c[1]['cells'][0]:,}" for c in columns]))

    width = max(len(row[0]) for row in rows) + 2
    cell = max(max(len(value) for value in row[1]) for row in rows) + 2
    print("T3 power, OpenSTA, typical corner, unplaced netlist, activity of the T3 test on the RTL")
    print(" " * width + "".join(f"{f'{c[0]}% load':>{cell}}" for c in columns))
    for label, values in rows:
        print(f"{label:<{width}}" + "".join(f"{value:>{cell}}" for value in values))
    return 0


if __name__ == "__main__":
    sys.exit(main())
