#!/usr/bin/env python3
# ============================================================================
# saif_window.py : sets a SAIF file's duration to its dump window
# ============================================================================
"""Rewrite the DURATION of a Verilator SAIF file to the traced window.

Verilator counts toggles from the $dumpvars call but writes the whole run's
length as DURATION. The window start is read from the simulation log.
"""

import re
import sys

START_RE = re.compile(r"^SAIF window opens at (\d+)")
DURATION_RE = re.compile(r"\(DURATION (\d+)\)")


def main():
    if len(sys.argv) != 4:
        print("usage: saif_window.py LOG SAIF_IN SAIF_OUT", file=sys.stderr)
        return 1
    log, source, target = sys.argv[1:]
    starts = [int(m.group(1)) for m in map(START_RE.match, open(log).read().splitlines()) if m]
    if len(starts) != 1:
        print(f"saif_window: {len(starts)} window start lines in {log}", file=sys.stderr)
        return 1
    text = open(source).read()
    match = DURATION_RE.search(text)
    if not match:
        print(f"saif_window: no DURATION in {source}", file=sys.stderr)
        return 1
    window = int(match.group(1)) - starts[0]
    if window <= 0:
        print(f"saif_window: window of {window} after the start at {starts[0]}", file=sys.stderr)
        return 1
    open(target, "w").write(text[:match.start()] + f"(DURATION {window})" + text[match.end():])
    print(f"saif_window: duration {match.group(1)} to {window}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
