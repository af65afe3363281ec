#!/usr/bin/env python3
# =============================================================================
# report.py : merge coverage data, judge lines, branches and cover points
# =============================================================================
"""Sums Verilator's coverage counts against the targets.

Every run writes its own coverage file, named after its make target. The
hierarchy field is dropped from each point before verilator_coverage merges
the files, so a line reached in a unit testbench and the same line reached
at the top level count as one point. The counts themselves come from
verilator_coverage's own summary, run once on the whole RTL and once per
file.
"""

import argparse
import glob
import os
import re
import subprocess
import sys

POINT = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY = re.compile(r"^\s+(line|branch|user)\s+:\s+[\d.]+%\s+\(\s*(\d+)/\s*(\d+)\)$")
FIELD_SEP = "\x01"
VALUE_SEP = "\x02"


class ReportError(Exception):
    pass


# -----------------------------------------------------------------------------
# Coverage files
# -----------------------------------------------------------------------------
def fields_of(key):
    fields = {}
    for part in key.split(FIELD_SEP):
        if not part:
            continue
        if VALUE_SEP not in part:
            raise ReportError(f"unparsed point key {key!r}")
        name, value = part.split(VALUE_SEP, 1)
        fields[name] = value
    for name in ("f", "l", "t", "page"):
        if name not in fields:
            raise ReportError(f"point without field {name}: {key!r}")
    return fields


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        first = handle.readline()
        if not first.startswith("# SystemC::Coverage"):
            raise ReportError(f"{path}: not a Verilator coverage file")
        for number, line in enumerate(handle, 2):
            line = line.rstrip("\n")
            if not line:
                continue
            match = POINT.match(line)
            if not match:
                raise ReportError(f"{path}:{number}: unparsed line")
            points.append((match.group(1), int(match.group(2))))
    return points


def normalized_key(key):
    # Hierarchy out, and the parameter suffix of a specialized module out
    # of the page, so every instance and configuration of a line is one point
    parts = []
    for part in key.split(FIELD_SEP):
        if part.startswith("h" + VALUE_SEP):
            continue
        if part.startswith("page" + VALUE_SEP):
            part = re.sub(r"__[A-Za-z0-9_]*$", "", part)
        parts.append(part)
    return FIELD_SEP.join(parts)


def write_points(path, points):
    with open(path, "w", encoding="latin-1") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for key, count in points:
            handle.write(f"C '{key}' {count}\n")


def summary_of(data_file, annotate_dir):
    result = subprocess.run(
        ["verilator_coverage", "--annotate", annotate_dir, data_file],
        capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise ReportError(f"verilator_coverage failed on {data_file}: {result.stderr.strip()}")
    counts = {}
    for line in result.stdout.splitlines():
        match = SUMMARY.match(line)
        if match:
            counts[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    for kind in ("line", "branch"):
        if kind not in counts:
            raise ReportError(f"no {kind} figure in the summary of {data_file}")
    return counts


# Each exclusion follows a comment with its reason, which ends in a quoted
# text that the first excluded line must hold, so an exclusion whose lines
# have moved fails the report instead of hiding other logic.
EXCLUDE = re.compile(r'^coverage_off\s+-file\s+"([^"]+)"\s+-lines\s+(\d+)(?:\s*-\s*(\d+))?\s*$')
REASON = re.compile(r'^//\s*(.*"([^"]+)")\s*$')


def check_exclusions(path):
    excluded = []
    reason = None
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            match = REASON.match(line)
            if match:
                reason = match
                continue
            if not line.startswith("coverage_off"):
                if line and not line.startswith("//") and line != "`verilator_config":
                    raise ReportError(f"{path}:{number}: unparsed line")
                reason = None
                continue
            match = EXCLUDE.match(line)
            if not match:
                raise ReportError(f"{path}:{number}: unparsed exclusion")
            if reason is None:
                raise ReportError(f"{path}:{number}: exclusion without a reason")
            name, first = match.group(1), int(match.group(2))
            last = int(match.group(3) or first)
            with open(name, encoding="utf-8") as source:
                lines = source.read().splitlines()
            if last > len(lines) or reason.group(2) not in lines[first - 1]:
                raise ReportError(f"{path}:{number}: {name}:{first} no longer holds "
                                  f"{reason.group(2)!r}")
            excluded.append((name, first, last, reason.group(1)))
            reason = None
    return excluded


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--rtl", required=True, help="file list of the RTL")
    parser.add_argument("--points", required=True, help="cover point table")
    parser.add_argument("--exclude", required=True, help="exclusion file")
    parser.add_argument("--line", type=float, required=True)
    parser.add_argument("--branch", type=float, required=True)
    parser.add_argument("--tests", default="", help="targets that must have data")
    parser.add_argument("--optional", default="", help="known-issue targets")
    parser.add_argument("--known-misses", default="", help="cover points listed as known issues")
    args = parser.parse_args()

    failures = []
    os.makedirs(args.out, exist_ok=True)

    # Data of every run
    files = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    if not files:
        raise ReportError(f"no coverage data in {args.data}")
    names = {os.path.basename(f)[:-4] for f in files}
    optional = set(args.optional.split())
    for target in args.tests.split():
        if target in names or any(n.startswith(target + "-") for n in names):
            continue
        if target in optional:
            print(f"KNOWN-ISSUE no coverage data from {target}")
        else:
            failures.append(f"no coverage data from {target}")
    print(f"coverage files: {len(files)}")

    # Merge by source point
    norm_dir = os.path.join(args.out, "normalized")
    os.makedirs(norm_dir, exist_ok=True)
    for stale in glob.glob(os.path.join(norm_dir, "*.dat")):
        os.remove(stale)
    for path in files:
        points = [(normalized_key(k), c) for k, c in read_points(path)]
        write_points(os.path.join(norm_dir, os.path.basename(path)), points)
    merged = os.path.join(args.out, "merged.dat")
    result = subprocess.run(
        ["verilator_coverage", "--write", merged] + sorted(glob.glob(os.path.join(norm_dir, "*.dat"))),
        capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise ReportError(f"verilator_coverage --write failed: {result.stderr.strip()}")
    points = read_points(merged)

    # Exclusions, applied again here so that data built before a change of
    # the exclusion file is judged by the current one
    excluded = check_exclusions(args.exclude)
    kept = []
    for key, count in points:
        fields = fields_of(key)
        name = os.path.normpath(fields["f"])
        line = int(fields["l"])
        if not any(name == e[0] and e[1] <= line <= e[2] for e in excluded):
            kept.append((key, count))
    points = kept

    # RTL points only, split by file
    with open(args.rtl, encoding="utf-8") as handle:
        rtl_files = [line.strip() for line in handle if line.strip() and not line.startswith("#")]
    by_file = {name: [] for name in rtl_files}
    user_points = []
    for key, count in points:
        fields = fields_of(key)
        name = os.path.normpath(fields["f"])
        if fields["t"] == "user":
            user_points.append((fields, count))
        if name in by_file:
            by_file[name].append((key, count))

    rtl_dir = os.path.join(args.out, "rtl")
    os.makedirs(rtl_dir, exist_ok=True)
    whole = [p for name in rtl_files for p in by_file[name]]
    write_points(os.path.join(rtl_dir, "all.dat"), whole)
    total = summary_of(os.path.join(rtl_dir, "all.dat"), os.path.join(args.out, "annotated"))

    print()
    print(f"{'file':<40} {'lines':>16} {'branches':>16}")
    for name in rtl_files:
        if not by_file[name]:
            print(f"{name:<40} {'no points':>16} {'no points':>16}")
            continue
        subset = os.path.join(rtl_dir, os.path.basename(name) + ".dat")
        write_points(subset, by_file[name])
        counts = summary_of(subset, os.path.join(rtl_dir, "annotated_one"))
        cells = []
        for kind in ("line", "branch"):
            hit, all_points = counts[kind]
            cells.append(f"{hit}/{all_points} {percent(hit, all_points):5.1f}%")
        print(f"{name:<40} {cells[0]:>16} {cells[1]:>16}")

    line_hit, line_all = total["line"]
    branch_hit, branch_all = total["branch"]
    line_pct = percent(line_hit, line_all)
    branch_pct = percent(branch_hit, branch_all)
    print(f"{'total':<40} {f'{line_hit}/{line_all} {line_pct:5.1f}%':>16} "
          f"{f'{branch_hit}/{branch_all} {branch_pct:5.1f}%':>16}")
    if line_pct < args.line:
        failures.append(f"line coverage {line_pct:.1f}% below {args.line:g}%")
    if branch_pct < args.branch:
        failures.append(f"branch coverage {branch_pct:.1f}% below {args.branch:g}%")
    print(f"annotated sources: {os.path.join(args.out, 'annotated')}")

    # Exclusions
    print(f"exclusions: {len(excluded)} in {args.exclude}")
    for name, first, last, reason in excluded:
        print(f"  {name}:{first}-{last}  {reason}")

    # Cover points
    known = set(args.known_misses.split())
    print()
    with open(args.points, encoding="utf-8") as handle:
        rows = [line.rstrip("\n") for line in handle if line.strip() and not line.startswith("#")]
    if not rows:
        failures.append(f"no cover points in {args.points}")
    for row in rows:
        parts = row.split(None, 1)
        if len(parts) != 2:
            raise ReportError(f"{args.points}: unparsed line {row!r}")
        label, text = parts
        found = [c for f, c in user_points if f.get("o") == label]
        hits = sum(found)
        if not found:
            failures.append(f"cover point {label} is not in the coverage data")
            print(f"MISSING {label:<28} {text}")
        elif hits:
            state = "KNOWN-ISSUE-NOW-HIT" if label in known else "HIT"
            print(f"{state} {label:<28} {hits:>8}  {text}")
        elif label in known:
            print(f"KNOWN-ISSUE {label:<28} not hit  {text}")
        else:
            failures.append(f"cover point {label} not hit")
            print(f"MISS {label:<28} not hit  {text}")

    print()
    for failure in failures:
        print(f"COVERAGE FAIL {failure}")
    if failures:
        return 1
    print("COVERAGE PASS")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError) as error:
        print(f"COVERAGE FAIL {error}")
        sys.exit(1)
