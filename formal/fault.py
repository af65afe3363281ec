#!/usr/bin/env python3
# =============================================================================
# fault.py : run one proof on a copy with a planted fault
# =============================================================================

import argparse
import csv
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "formal" / "faults.tsv"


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


def unescape(text):
    return text.replace("\\t", "\t").replace("\\n", "\n")


# -----------------------------------------------------------------------------
# Copy and fault
# -----------------------------------------------------------------------------
def make_copy(fault, tree):
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    for folder in ("rtl", "formal"):
        shutil.copytree(ROOT / folder, tree / folder)
    target = tree / fault["file"]
    text = target.read_text()
    old = unescape(fault["old"])
    new = unescape(fault["new"])
    count = text.count(old)
    if count != 1:
        raise SystemExit(f"fault {fault['id']}: {fault['file']} holds the original text {count} times, not once")
    target.write_text(text.replace(old, new))

    # ABC's counterexample is replayed by simulation rather than by smtbmc,
    # which stalled for more than ten minutes on a trace of 68 steps.
    for sby in (tree / "formal").glob("*/*.sby"):
        sby.write_text(sby.read_text().replace("[options]\n", "[options]\nvcd_sim on\n", 1))


# -----------------------------------------------------------------------------
# Result of the sby run
# -----------------------------------------------------------------------------
def read_result(run):
    status = run / "status"
    result = status.read_text().split()[0] if status.exists() else "ERROR"
    log = (run / "logfile.txt").read_text() if (run / "logfile.txt").exists() else ""

    # summary lines name each failed assertion with the step of its trace
    failed = re.findall(r"summary:\s+failed assertion \S+?\.(\w+) at \S+ (?:in )?step (\d+)", log)
    names = ",".join(sorted({name for name, _ in failed})) or "none"
    step = min((int(step) for _, step in failed), default=None)
    return result, "none" if step is None else str(step), names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("fault")
    parser.add_argument("build")
    args = parser.parse_args()

    faults = read_faults()
    if args.fault not in faults:
        raise SystemExit(f"fault {args.fault}: not in {TABLE.name}")
    fault = faults[args.fault]
    unit, task = fault["task"].split(":")

    base = Path(args.build).resolve() / args.fault
    tree = base / "tree"
    run = base / "run"
    make_copy(fault, tree)
    if run.exists():
        shutil.rmtree(run)

    sby = Path("formal") / unit / f"{unit}.sby"
    depth = "none"
    for line in (tree / sby).read_text().splitlines():
        if re.fullmatch(rf"{task}: depth \d+", line):
            depth = line.split()[-1]

    start = time.time()
    with open(base / "sby.log", "w") as log:
        subprocess.run(["sby", "-f", str(sby), task, "-d", str(run)], cwd=tree, stdout=log,
                       stderr=subprocess.STDOUT, check=False)
    seconds = int(time.time() - start)
    result, step, names = read_result(run)

    # The fault is caught only when its assertion fails with a counterexample.
    caught = result == "FAIL" and step != "none" and fault["assertion"] in names.split(",")
    line = (f"fault {args.fault:<4} {unit}:{task:<6} depth {depth:<4} {result:<8} "
            f"step {step:<4} {names:<16} {seconds:6d} s {'caught' if caught else 'NOT CAUGHT'}")
    print(line)
    (base / "result").write_text(line + "\n")
    return 0 if caught else 1


if __name__ == "__main__":
    sys.exit(main())
