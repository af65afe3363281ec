#!/usr/bin/env python3
# =============================================================================
# fault.py : run one top-level case on a copy with a planted fault
# =============================================================================

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "tb" / "faults.tsv"
COPIED = ("Makefile", "rtl", "dv", "tests", "scripts")


# -----------------------------------------------------------------------------
# Fault table
# -----------------------------------------------------------------------------
def read_faults():
    faults = {}
    with open(TABLE, newline="") as handle:
        rows = (line for line in handle if line.strip() and not line.startswith("#"))
        for row in csv.DictReader(rows, delimiter="\t"):
            faults[row["id"]] = row
    return faults


# -----------------------------------------------------------------------------
# Copy and fault
# -----------------------------------------------------------------------------
def make_copy(fault, tree):
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, tree / name, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, tree / name)
    target = tree / fault["file"]
    text = target.read_text()
    count = text.count(fault["old"])
    if count != 1:
        raise SystemExit(f"fault {fault['id']}: {fault['file']} holds the original line {count} times, not once")
    target.write_text(text.replace(fault["old"], fault["new"]))


# -----------------------------------------------------------------------------
# First failure of the case
# -----------------------------------------------------------------------------
def first_failure(log_path):
    if not log_path.exists():
        return "no simulation log"
    text = log_path.read_text(errors="replace")
    match = re.search(r"^TB FAIL (.*)$", text, re.MULTILINE)
    if match:
        return match.group(1)
    match = re.search(r"^(%Error.*)$", text, re.MULTILINE)
    if match:
        return match.group(1)
    if re.search(r"^TB PASS$", text, re.MULTILINE):
        return "TB PASS"
    return "no result line"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("fault")
    parser.add_argument("build")
    parser.add_argument("--jobs", default="2")
    args = parser.parse_args()

    faults = read_faults()
    if args.fault not in faults:
        raise SystemExit(f"fault {args.fault}: not in {TABLE.name}")
    fault = faults[args.fault]

    # A build left from an earlier run is removed, because the copy keeps
    # the source times and make would take its objects as up to date.
    base = Path(args.build).resolve() / "tb-fault" / args.fault
    tree = base / "tree"
    build = base / "build"
    if base.exists():
        shutil.rmtree(base)
    make_copy(fault, tree)

    # The copy compiles mostly unchanged C++, so it shares the compiler cache
    # of the build folder that started it.
    env = dict(os.environ)
    env.setdefault("CCACHE_DIR", str(Path(args.build).resolve() / "ccache"))
    target = fault["target"]
    start = time.time()
    with open(base / "make.log", "w") as log:
        status = subprocess.run(["make", "--no-print-directory", f"BUILD={build}",
                                 f"JOBS={args.jobs}", target], cwd=tree, env=env, stdout=log,
                                stderr=subprocess.STDOUT, check=False).returncode
    seconds = int(time.time() - start)

    folder = "top_small" if target.startswith("top-small-") else "top"
    case = re.sub(r"^top-(small-)?", "", target)
    failure = first_failure(build / folder / case / "sim.log")

    # Caught only when the simulation stopped and its first failure is the rule
    caught = status != 0 and failure.startswith(f"rule {fault['rule']},")
    line = (f"fault {args.fault} rule {fault['rule']} {target} {seconds} s "
            f"{'caught' if caught else 'NOT CAUGHT'}: {failure}")
    print(line)
    (base / "result").write_text(line + "\n")
    return 0 if caught else 1


if __name__ == "__main__":
    sys.exit(main())
