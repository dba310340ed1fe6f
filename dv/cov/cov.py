#!/usr/bin/env python3
# ============================================================================
# cov.py : run coverage tests, merge, report and check the figures
# ============================================================================
"""Coverage run for `make coverage`.

binaries  prints the test binaries of the lists, one a line.
run     runs the test commands of a list (as printed by `make -n`, one
        run_test.sh line each) with ASL_COV_FILE set per test, then merges,
        annotates and checks, as `report` does.
report  merges the data files of a folder, writes the annotated sources and
        the summary, applies the exclusions and checks the threshold.

Line figure: source lines named by Verilator's line-coverage points (the S
field of block, if, else, elsif and case points), hit when any point naming
the line counted. Branch figure: every arm of an if, else-if chain, case and
?: (points of type branch, and line points of kind case and elsif), hit when
it counted. Points are merged over instances, builds and tests by file, line,
column and kind. Only files under rtl/ enter the figures. A missed cover
point, or a top-level log without its stats or counters line, fails the run.
"""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time
from collections import defaultdict

BRANCH_LINE_KINDS = {"case", "elsif"}


class CovError(Exception):
    pass


# -------------------------------------------------------------- test list
def parse_tests(path):
    tests = []
    with open(path) as handle:
        text = handle.read().replace("\\\n", " ")
    for raw in text.split("\n"):
        words = raw.split()
        if not words or not words[0].endswith("run_test.sh"):
            continue
        if len(words) < 5:
            raise CovError(f"unparsed test line: {raw.strip()}")
        name, limit, binary, args = words[2], words[3], words[4], words[5:]
        if not limit.isdigit():
            raise CovError(f"unparsed time-out in: {raw.strip()}")
        tests.append({"name": name, "timeout": int(limit), "binary": binary, "args": args})
    if not tests:
        raise CovError(f"no test commands in {path}")
    names = [t["name"] for t in tests]
    if len(set(names)) != len(names):
        raise CovError("duplicate test names in the list")
    return tests


def known_failures(path="dv/known_failures.txt"):
    names = set()
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    names.add(line.split()[0])
    return names


def run_tests(tests, out, jobs, scale):
    results = os.path.join(out, "results")
    dats = os.path.join(out, "dat")
    os.makedirs(results, exist_ok=True)
    os.makedirs(dats, exist_ok=True)

    def one(item):
        group, test = item
        dat = os.path.join(dats, test["name"] + ".dat")
        if os.path.exists(dat):
            os.remove(dat)
        env = dict(os.environ, ASL_COV_FILE=os.path.abspath(dat))
        cmd = ["dv/scripts/run_test.sh", results, test["name"], str(test["timeout"] * scale),
               test["binary"]] + test["args"]
        start = time.time()
        proc = subprocess.run(cmd, env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True)
        took = time.time() - start
        sys.stdout.write(f"{proc.stdout.rstrip()}  [{group}, {took:.0f} s]\n")
        sys.stdout.flush()
        return test["name"], dat

    order = sorted(tests, key=lambda item: -item[1]["timeout"])
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        return list(pool.map(one, order))


# -------------------------------------------------------------- data files
def parse_dat(path):
    """Return {(file, line, col, type, kind): (count, lines)} for one file."""
    points = {}
    with open(path, encoding="utf-8", errors="replace") as handle:
        head = handle.readline()
        if not head.startswith("# SystemC::Coverage"):
            raise CovError(f"{path}: not a coverage data file")
        for raw in handle:
            if not raw.startswith("C '"):
                if raw.strip():
                    raise CovError(f"{path}: unparsed line {raw[:60]!r}")
                continue
            end = raw.rfind("' ")
            body, count = raw[3:end], raw[end + 2:].strip()
            fields = {}
            for item in body.split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            if not count.isdigit() or "f" not in fields or "l" not in fields:
                raise CovError(f"{path}: unparsed point {raw[:80]!r}")
            kind_type = fields.get("t", "")
            if kind_type not in ("line", "branch"):
                continue
            key = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), kind_type,
                   fields.get("o", ""))
            lines = expand_lines(fields.get("S", ""))
            old = points.get(key)
            points[key] = ((old[0] if old else 0) + int(count), lines)
    return points


def expand_lines(spec):
    lines = set()
    for part in filter(None, spec.split(",")):
        if "-" in part:
            low, high = part.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        else:
            lines.add(int(part))
    return frozenset(lines)


def merge(point_sets):
    merged = {}
    for points in point_sets:
        for key, (count, lines) in points.items():
            old = merged.get(key)
            merged[key] = ((old[0] if old else 0) + count, lines | (old[1] if old else frozenset()))
    return merged


# -------------------------------------------------------------- exclusions
EXCL_RE = re.compile(r"^(\S+):(\d+)(?:-(\d+))?$")


def parse_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            parts = [p.strip() for p in text.split("|")]
            if len(parts) != 4 or not all(parts):
                raise CovError(f"{path}:{number}: want 'file:line[-line] | kind | text | reason'")
            where, kind, snippet, reason = parts
            match = EXCL_RE.match(where)
            if not match:
                raise CovError(f"{path}:{number}: bad location {where!r}")
            low = int(match.group(2))
            high = int(match.group(3) or low)
            source = match.group(1)
            if not os.path.exists(source):
                raise CovError(f"{path}:{number}: no file {source}")
            with open(source) as src:
                text_lines = src.read().split("\n")
            if low > len(text_lines) or snippet not in text_lines[low - 1]:
                raise CovError(f"{path}:{number}: stale, {source}:{low} does not hold {snippet!r}")
            rules.append({"file": source, "low": low, "high": high, "kind": kind,
                          "reason": reason, "where": f"{path}:{number}", "used": 0, "hit": 0})
    return rules


def excluded(rules, key):
    for rule in rules:
        if rule["file"] == key[0] and rule["low"] <= key[1] <= rule["high"] and \
                rule["kind"] in ("*", key[4]):
            return rule
    return None


# -------------------------------------------------------------- figures
def figures(points, rules, prefix="rtl/"):
    per_file = defaultdict(lambda: {"lines": {}, "branches": {}})
    for rule in rules:
        rule["used"] = rule["hit"] = 0
    excluded_lines = defaultdict(set)
    for key, (count, lines) in points.items():
        if not key[0].startswith(prefix):
            continue
        entry = per_file[key[0]]
        rule = excluded(rules, key)
        if rule:
            rule["used"] += 1
            rule["hit"] += count > 0
            excluded_lines[key[0]].update(lines)
            continue
        for line in lines:
            entry["lines"][line] = entry["lines"].get(line, False) or count > 0
        if key[3] == "branch" or key[4] in BRANCH_LINE_KINDS:
            entry["branches"][key] = count > 0
    return per_file


def pct(hit, total):
    return 100.0 * hit / total if total else 100.0


def summarize(per_file):
    rows = []
    totals = [0, 0, 0, 0]
    for name in sorted(per_file):
        entry = per_file[name]
        lh = sum(entry["lines"].values())
        lt = len(entry["lines"])
        bh = sum(entry["branches"].values())
        bt = len(entry["branches"])
        rows.append((name, lh, lt, bh, bt))
        for i, value in enumerate((lh, lt, bh, bt)):
            totals[i] += value
    return rows, totals


def table(rows, totals):
    out = [f"{'file':40s} {'lines':>16s} {'branches':>16s}"]
    for name, lh, lt, bh, bt in rows:
        out.append(f"{name:40s} {lh:5d}/{lt:5d} {pct(lh, lt):5.1f}% {bh:5d}/{bt:5d} {pct(bh, bt):5.1f}%")
    lh, lt, bh, bt = totals
    out.append(f"{'total':40s} {lh:5d}/{lt:5d} {pct(lh, lt):5.1f}% {bh:5d}/{bt:5d} {pct(bh, bt):5.1f}%")
    return out


def uncovered(per_file):
    out = []
    for name in sorted(per_file):
        entry = per_file[name]
        for line in sorted(l for l, hit in entry["lines"].items() if not hit):
            out.append(f"{name}:{line}: line")
        for key in sorted(k for k, hit in entry["branches"].items() if not hit):
            out.append(f"{name}:{key[1]}:{key[2]}: branch {key[4]}")
    return out


# -------------------------------------------------------------- cover points
# The cover points of doc/testplan.rst, each judged from the stats line, the
# counters at the end, the T4 line or the "cover" lines of the test logs.
COVER_POINTS = [
    ("every decision kind", [("stats", k) for k in ("keep", "cong", "hash", "remap", "nopath")]),
    ("hit, start and collision", [("stats", k) for k in ("hit", "start", "collision")]),
    ("dependent descriptor", [("stats", "dependent")]),
    ("tile overflow", [("counter", "TILE_OVF")]),
    ("commit under traffic", [("cover", "commit_under_traffic")]),
    ("disable and recommit", [("cover", "disable_recommit")]),
    ("post-init window", [("stats", "window_starts")]),
    ("flush refused while busy", [("cover", "flush_refused_busy")]),
    ("seeds changed at a flush", [("cover", "seeds_changed_at_flush")]),
    ("from-leaf queue merge", [("cover", "queue_merge_stimulus")]),
    ("bad shim version", [("counter", "SHIM_BAD")]),
    ("uplink flap inside a burst", [("cover", "uplink_flap_in_burst")]),
    ("status and ADMIN_DOWN falls", [("t4", "status"), ("t4", "admin")]),
    ("reset under traffic", [("cover", "reset_under_traffic")]),
    ("access in cycle 0", [("cover", "access_in_cycle0")]),
]


def log_facts(path):
    facts = defaultdict(int)
    with open(path, errors="replace") as handle:
        for line in handle:
            if line.startswith("stats:"):
                facts[("section", "stats")] += 1
                for key, value in re.findall(r"(\w+)=(\d+)", line):
                    facts[("stats", key)] += int(value)
            elif line.startswith("counters at end:"):
                facts[("section", "counters")] += 1
                for key, value in re.findall(r"(\w+)=(\d+)", line):
                    facts[("counter", key)] += int(value)
            elif line.startswith("cover "):
                words = line.split()
                if len(words) == 3 and words[2].isdigit():
                    facts[("cover", words[1])] += int(words[2])
            elif line.startswith("T4:"):
                match = re.search(r"uplink (-?\d+) cycles after the fall \(status\), (-?\d+)", line)
                if match:
                    facts[("t4", "status")] += int(match.group(1)) >= 0
                    facts[("t4", "admin")] += int(match.group(2)) >= 0
    return facts


def cover_points(out, names, known):
    """Cover-point lines and errors. A top-level log that is missing, or that
    lacks its stats or counters section, is an error unless the test is a
    listed known failure, and so is a cover point that no log hits."""
    per_test = {}
    errors = []
    if not names:
        errors.append("no top-level tests for the cover points")
    for name in names:
        log = os.path.join(out, "results", name + ".log")
        if not os.path.exists(log):
            if name not in known:
                errors.append(f"missing log {log}")
            continue
        per_test[name] = log_facts(log)
        for section in ("stats", "counters"):
            if not per_test[name].get(("section", section)) and name not in known:
                errors.append(f"{log}: no {section} line")
    lines = ["test-plan cover points (from the top-level test logs):"]
    missed = 0
    for point, needs in COVER_POINTS:
        parts = []
        all_hit = True
        for need in needs:
            total = sum(f.get(need, 0) for f in per_test.values())
            tests = sorted(n for n, f in per_test.items() if f.get(need, 0) > 0)
            where = ", ".join(tests[:3]) + (f" +{len(tests) - 3}" if len(tests) > 3 else "")
            parts.append(f"{need[1]}={total}" + (f" [{where}]" if tests else ""))
            all_hit &= total > 0
        missed += not all_hit
        if not all_hit:
            errors.append(f"cover point missed: {point}")
        lines.append(f"  {'hit ' if all_hit else 'MISS'} {point:30s} {'; '.join(parts)}")
    lines.append(f"cover points hit: {len(COVER_POINTS) - missed} of {len(COVER_POINTS)}")
    return lines, errors


# -------------------------------------------------------------- report
def report(out, groups, exclusions, threshold):
    errors = []
    dat_files = []
    for group, names in groups.items():
        for name in names:
            dat = os.path.join(out, "dat", name + ".dat")
            if not os.path.exists(dat) or os.path.getsize(dat) == 0:
                errors.append(f"missing coverage data: {dat}")
            else:
                dat_files.append((group, dat))
    if not dat_files:
        raise CovError("no coverage data files")

    merged_dat = os.path.join(out, "merged.dat")
    tool = subprocess.run(["verilator_coverage", "--write", merged_dat] + [d for _, d in dat_files],
                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if tool.returncode != 0 or not os.path.exists(merged_dat):
        raise CovError(f"verilator_coverage --write failed:\n{tool.stdout}")
    annotated = os.path.join(out, "annotated")
    tool = subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1",
                           merged_dat], stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(out, "verilator_coverage.txt"), "w") as handle:
        handle.write(tool.stdout)
    if tool.returncode != 0:
        raise CovError(f"verilator_coverage --annotate failed:\n{tool.stdout}")

    rules = parse_exclusions(exclusions)
    merged = parse_dat(merged_dat)
    by_group = defaultdict(list)
    for group, dat in dat_files:
        by_group[group].append(parse_dat(dat))
    union = merge(p for sets in by_group.values() for p in sets)
    if set(union) != set(merged):
        errors.append("merged data file and the per-test files name different points")

    lines = []
    per_file = figures(merged, rules)
    rows, totals = summarize(per_file)
    if not rows or totals[1] == 0 or totals[3] == 0:
        raise CovError("no rtl/ points in the merged data")
    lines.append(f"coverage of rtl/ over {len(dat_files)} tests, exclusions from {exclusions}")
    lines += table(rows, totals)
    for group in sorted(by_group):
        if len(by_group) < 2:
            break
        group_files = figures(merge(by_group[group]), rules)
        with open(os.path.join(out, f"uncovered_{group}.txt"), "w") as handle:
            handle.write("\n".join(uncovered(group_files)) + "\n")
        _, group_totals = summarize(group_files)
        lh, lt, bh, bt = group_totals
        lines.append(f"{group + ' tests only':40s} {lh:5d}/{lt:5d} {pct(lh, lt):5.1f}% "
                     f"{bh:5d}/{bt:5d} {pct(bh, bt):5.1f}%")
    per_file = figures(merged, rules)  # the group figures above reset the rule counts
    sources = sorted(os.path.join(root, name) for root, _, names in os.walk("rtl")
                     for name in names if name.endswith(".v"))
    silent = [path for path in sources if path not in per_file]
    if silent:
        lines.append("rtl files with no line or branch points (continuous assignments and "
                     "instances only): " + ", ".join(silent))
    lines.append("exclusions:")
    for rule in rules:
        state = "" if rule["used"] else "  (matches no point)"
        if rule["hit"]:
            state += f"  ({rule['hit']} excluded points were hit)"
        lines.append(f"  {rule['file']}:{rule['low']}-{rule['high']} {rule['kind']}: "
                     f"{rule['used']} points, {rule['reason']}{state}")
        if not rule["used"]:
            errors.append(f"exclusion {rule['where']} matches no point")
    missing = uncovered(per_file)
    with open(os.path.join(out, "uncovered.txt"), "w") as handle:
        handle.write("\n".join(missing) + "\n")
    lh, lt, bh, bt = totals
    line_pct, branch_pct = pct(lh, lt), pct(bh, bt)
    lines.append(f"lines {line_pct:.2f}% ({lh}/{lt}), branches {branch_pct:.2f}% ({bh}/{bt}), "
                 f"target {threshold:.0f}%; not covered: {len(missing)} items in {out}/uncovered.txt, "
                 f"annotated sources in {annotated}")
    if line_pct < threshold:
        errors.append(f"line coverage {line_pct:.2f}% below {threshold:.0f}%")
    if branch_pct < threshold:
        errors.append(f"branch coverage {branch_pct:.2f}% below {threshold:.0f}%")
    point_lines, point_errors = cover_points(out, groups.get("top", []), known_failures())
    lines += point_lines
    errors += point_errors
    with open(os.path.join(out, "summary.txt"), "w") as handle:
        handle.write("\n".join(lines + [f"ERROR {e}" for e in errors]) + "\n")
    print("\n".join(lines))
    return errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=("binaries", "run", "report"))
    parser.add_argument("--out", required=True)
    parser.add_argument("--tests", action="append", default=[],
                        help="GROUP=FILE, a list of run_test.sh lines")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout-scale", type=int, default=3)
    parser.add_argument("--exclusions", default="dv/cov/exclusions.txt")
    parser.add_argument("--threshold", type=float, default=90.0)
    args = parser.parse_args()

    try:
        groups = {}
        all_tests = []
        for spec in args.tests:
            group, path = spec.split("=", 1)
            tests = parse_tests(path)
            groups[group] = [t["name"] for t in tests]
            all_tests += [(group, t) for t in tests]
        if not all_tests:
            raise CovError("no test lists given")
        if args.mode == "binaries":
            seen = []
            for _, test in all_tests:  # first list first, so the long builds start early
                if test["binary"] not in seen:
                    seen.append(test["binary"])
            print("\n".join(seen))
            return 0
        errors = []
        if args.mode == "run":
            for _, test in all_tests:
                if not os.access(test["binary"], os.X_OK):
                    raise CovError(f"missing binary {test['binary']}")
            start = time.time()
            ran = run_tests(all_tests, args.out, args.jobs, args.timeout_scale)
            print(f"ran {len(ran)} tests in {time.time() - start:.0f} s")
        known = known_failures()
        failed = []
        for _, test in all_tests:
            result_file = os.path.join(args.out, "results", test["name"] + ".result")
            result = open(result_file).read().strip() if os.path.exists(result_file) else "FAIL no result"
            if not result.startswith("PASS") and test["name"] not in known:
                failed.append(f"{test['name']} ({result})")
        errors += [f"test failed: {f}" for f in failed]
        errors += report(args.out, groups, args.exclusions, args.threshold)
    except (CovError, OSError, ValueError) as err:
        print(f"COVERAGE FAIL {err}")
        return 1
    for error in errors:
        print(f"ERROR {error}")
    if errors:
        print(f"COVERAGE FAIL {len(errors)} errors")
        return 1
    print("COVERAGE PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
