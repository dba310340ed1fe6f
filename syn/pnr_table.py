#!/usr/bin/env python3
# ============================================================================
# pnr_table.py : table of layout run results
# ============================================================================
"""Read the reports of layout runs and print one Markdown row per run.

Exit status 1 means a report, a section or a line could not be read, and
exit status 2 means every run was read but at least one fails a limit.
"""

import argparse
import math
import pathlib
import re
import sys

PLATFORM = "asap7"
VARIANT = "base"
CORNERS = ("WC", "BC")

# ---------------------------------------------------------------- record patterns
SCALAR_RE = re.compile(
    r"^(cells|macros|physical|nets_routed|nets_unrouted)\s+(\d+)$|"
    r"^(area_um2|core_um2)\s+(-?\d+(?:\.\d+)?)$"
)
TIMING_RE = re.compile(
    r"^timing (\w+) setup_ws_ps (\S+) setup_tns_ps (\S+) "
    r"hold_ws_ps (\S+) hold_tns_ps (\S+)$"
)
POWER_RE = re.compile(
    r"^power (\w+) internal_w (\S+) switching_w (\S+) leakage_w (\S+) total_w (\S+)$"
)
DRC_RE = re.compile(r"Number of violations = (\d+)")
ELAPSED_RE = re.compile(
    r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*"
    r"Peak memory: (\d+)KB\.$"
)
REQUIRED = ("cells", "macros", "physical", "area_um2", "core_um2",
            "nets_routed", "nets_unrouted")


class ReportError(Exception):
    pass


def to_float(text, where):
    try:
        return float(text)
    except ValueError:
        raise ReportError(f"{where}: not a number: {text}") from None


# ---------------------------------------------------------------- readers
def read_corners(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    record = {"timing": {}, "power": {}}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        where = f"{path}:{number}"
        line = line.strip()
        if not line:
            continue
        match = SCALAR_RE.match(line)
        if match:
            key = match.group(1) or match.group(3)
            value = match.group(2) or match.group(4)
            record[key] = to_float(value, where)
            continue
        match = TIMING_RE.match(line)
        if match:
            record["timing"][match.group(1)] = [to_float(v, where) for v in match.groups()[1:]]
            continue
        match = POWER_RE.match(line)
        if match:
            record["power"][match.group(1)] = [to_float(v, where) for v in match.groups()[1:]]
            continue
        raise ReportError(f"{where}: unparsed line: {line}")
    for key in REQUIRED:
        if key not in record:
            raise ReportError(f"{path}: no {key} record")
    for corner in CORNERS:
        if corner not in record["timing"]:
            raise ReportError(f"{path}: no timing record for corner {corner}")
        if corner not in record["power"]:
            raise ReportError(f"{path}: no power record for corner {corner}")
    return record


def read_drc(log):
    # The router prints the count after each pass, and the last one stands.
    if not log.is_file():
        raise ReportError(f"missing log {log}")
    counts = DRC_RE.findall(log.read_text())
    if not counts:
        raise ReportError(f"{log}: no violation count")
    return int(counts[-1])


def read_elapsed(log_dir):
    logs = sorted(log_dir.glob("[1-6]_*.log"))
    if not logs:
        raise ReportError(f"no step logs in {log_dir}")
    seconds = 0.0
    peak_kb = 0
    for log in logs:
        if log.name.endswith(".tmp.log"):
            raise ReportError(f"{log}: step did not finish")
        lines = [l for l in log.read_text().splitlines() if l.startswith("Elapsed time:")]
        for line in lines:
            match = ELAPSED_RE.match(line.strip())
            if not match:
                raise ReportError(f"{log}: unparsed line: {line}")
            hours = int(match.group(1) or 0)
            seconds += hours * 3600 + int(match.group(2)) * 60 + float(match.group(3))
            peak_kb = max(peak_kb, int(match.group(4)))
    return seconds, peak_kb


# ---------------------------------------------------------------- checks
def failures(record, drc):
    found = []
    if record["nets_unrouted"] > 0:
        found.append(f"{record['nets_unrouted']:.0f} unrouted nets")
    if drc > 0:
        found.append(f"{drc} DRC violations")
    for corner in CORNERS:
        setup_ws, setup_tns, hold_ws, hold_tns = record["timing"][corner]
        if negative(setup_ws) or negative(setup_tns):
            found.append(f"setup {setup_ws:.3f} ps at {corner}")
        if negative(hold_ws) or negative(hold_tns):
            found.append(f"hold {hold_ws:.3f} ps at {corner}")
    return found


# A slack printed as -0.0 by an older report is a miss, not a pass.
def negative(value):
    return value < 0 or math.copysign(1.0, value) < 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=pathlib.Path, help="flow WORK_HOME")
    parser.add_argument("units", nargs="+", help="design tops of the runs")
    args = parser.parse_args()

    header = ("| Unit | Cells | Macros | Cell area um2 | Routed nets | Unrouted | DRC "
              "| WC setup slack ps | WC TNS ps | WC hold slack ps | BC setup slack ps | BC TNS ps | BC hold slack ps "
              "| Power WC mW | Run time | Peak GB | Result |")
    print(header)
    print("|" + " --- |" * (header.count("|") - 1))

    unreadable = False
    failing = False
    for unit in args.units:
        tail = pathlib.Path(PLATFORM) / unit / VARIANT
        try:
            record = read_corners(args.work / "reports" / tail / "7_corners.rpt")
            drc = read_drc(args.work / "logs" / tail / "5_2_route.log")
            seconds, peak_kb = read_elapsed(args.work / "logs" / tail)
        except ReportError as error:
            print(f"| {unit} | " + " | ".join(["-"] * 15) + " | unreadable |")
            print(f"pnr_table: {error}", file=sys.stderr)
            unreadable = True
            continue
        found = failures(record, drc)
        failing = failing or bool(found)
        wc = record["timing"]["WC"]
        bc = record["timing"]["BC"]
        cells = [
            unit,
            f"{record['cells']:,.0f}",
            f"{record['macros']:.0f}",
            f"{record['area_um2']:,.1f}",
            f"{record['nets_routed']:,.0f}",
            f"{record['nets_unrouted']:.0f}",
            f"{drc}",
            f"{wc[0]:.1f}", f"{wc[1]:.1f}", f"{wc[2]:.1f}",
            f"{bc[0]:.1f}", f"{bc[1]:.1f}", f"{bc[2]:.1f}",
            f"{record['power']['WC'][3] * 1e3:.2f}",
            f"{int(seconds // 3600)}:{int(seconds % 3600 // 60):02d}",
            f"{peak_kb / 1048576:.1f}",
            "met" if not found else "not met: " + ", ".join(found),
        ]
        print("| " + " | ".join(cells) + " |")

    if unreadable:
        return 1
    if failing:
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())
