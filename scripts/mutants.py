#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL mutants
# =============================================================================
"""Draw adds rows to dv/mutants/mutants.tsv; run applies each row to a copy
of the tree and runs the unit test named in the row."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

TABLE = "dv/mutants/mutants.tsv"
SURVIVORS = "dv/mutants/survivors.tsv"
UNITS = ["cmd", "axi", "coord", "window", "part", "sched", "rowcache", "pe",
         "acc", "wb"]
PER_UNIT = 3
HEADER = ("# Deliberate test bugs: each row is a one-line fault applied to a "
          "copy of the tree, never to the product.\n"
          "id\tunit\tfile\tline\tkind\told\tnew\ttest\n")

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("<=", "<"), (">=", ">"), (" < ", " <= "),
    (" > ", " >= "), ("&&", "||"), ("||", "&&"), ("+ 1", "- 1"),
    ("- 1", "+ 1"), ("1'b1", "1'b0"), ("1'b0", "1'b1"), (" + ", " - "),
    (" - ", " + "), ("!", ""), (" & ", " | "), (" | ", " & "), ("~", ""),
]
ASSIGN = re.compile(r"^(assign\s+)?[\w\[\]\.:'\s]+?\s*(<=|=)(?!=)\s*")
CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|ptr|full|empty|busy|done|last|stop|flush|"
    r"credit|pend|free|alloc|grant|req|hold|mark|wend|drain")


def candidate_lines(path):
    """Lines of logic outside assertion blocks that an operator applies to."""
    result = []
    in_assert = False
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_assert = True
            if in_assert:
                if stripped.startswith("`endif"):
                    in_assert = False
                continue
            if (not stripped or stripped.startswith("//")
                    or "localparam" in stripped or "parameter" in stripped
                    or stripped.startswith(("input", "output", "logic",
                                            "typedef", "import"))):
                continue
            code = stripped.split("//")[0]
            # Faults go into expressions only, never into the assignment
            # operator itself, so "a <= b" keeps its "<=".
            assign = ASSIGN.match(code)
            start = assign.end() if assign else 0
            for old, new in OPERATORS:
                if old in code[start:]:
                    result.append((number, text.rstrip("\n"), old, new,
                                   len(text) - len(text.lstrip()) + start))
                    break
    return result


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for line in handle:
                if line.startswith(("#", "id\t")) or not line.strip():
                    continue
                rows.append(line.rstrip("\n").split("\t"))
    return rows


def shuf(items, seed):
    """Order items by GNU shuf with a fixed random source."""
    source = f"build/mutants/seed_{seed}"
    os.makedirs("build/mutants", exist_ok=True)
    with open(source, "wb") as handle:
        handle.write((seed * 4096).encode())
    text = "\n".join(str(i) for i in range(len(items))) + "\n"
    out = subprocess.run(["shuf", f"--random-source={source}"], input=text,
                         capture_output=True, text=True, check=True).stdout
    return [items[int(i)] for i in out.split()]


def test_for(unit, path):
    """The unit test that a mutant of this file runs against."""
    if unit == "pe":
        return "test-pe-lane" if "lane" in path else "test-pe-cluster"
    return f"test-{unit}"


def changed_lines(path, since):
    """Line numbers of path that differ from revision since."""
    out = subprocess.run(["git", "diff", "-U0", since, "--", path],
                         capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", out, re.M):
        first, count = int(match.group(1)), int(match.group(2) or "1")
        numbers.update(range(first, first + count))
    return numbers


def draw(units, seed, since=None, extra=0):
    """Tops each unit up to PER_UNIT rows. With since, adds extra rows per
    unit drawn from the lines changed since that revision."""
    rows = read_table()
    drawn = {(r[2], r[3]) for r in rows}
    next_id = max([int(r[0][1:]) for r in rows] + [0]) + 1
    for position, unit in enumerate(units):
        have = [r for r in rows if r[1] == unit]
        need = extra if since else PER_UNIT - len(have)
        if need <= 0:
            continue
        files = sorted(f"rtl/{unit}/{name}" for name in os.listdir(f"rtl/{unit}")
                       if name.endswith(".sv"))
        pool = [(path,) + c for path in files for c in candidate_lines(path)]
        if since:
            changed = {path: changed_lines(path, since) for path in files}
            pool = [c for c in pool if c[1] in changed[c[0]]]
            have = []
        control = [c for c in pool if CONTROL_WORDS.search(c[2])]
        data = [c for c in pool if not CONTROL_WORDS.search(c[2])]
        # Alternate two and one control faults per unit, so half of them
        # land in control logic.
        # A unit whose row left the table (its line is gone) is topped up
        # with the kind it lost, from lines not drawn before.
        n_control = 2 if UNITS.index(unit) % 2 == 0 else 1
        n_control = min(need, max(0, n_control - sum(r[4] == "control" for r in have)))
        old_text = {r[5] for r in have}
        control = [c for c in control if (c[0], str(c[1])) not in drawn
                   and c[2].strip() not in old_text]
        data = [c for c in data if (c[0], str(c[1])) not in drawn
                and c[2].strip() not in old_text]
        picks = (shuf(control, f"{seed}-{unit}-control")[:n_control]
                 + shuf(data, f"{seed}-{unit}-data")[:need - n_control])
        for path, number, text, old, new, start in picks:
            kind = "control" if CONTROL_WORDS.search(text) else "data"
            mutated = text[:start] + text[start:].replace(old, new, 1)
            rows.append([f"M{next_id:02d}", unit, path, str(number), kind,
                         text.strip(), mutated.strip(), test_for(unit, path)])
            next_id += 1
    with open(TABLE, "w") as handle:
        handle.write(HEADER)
        for row in rows:
            handle.write("\t".join(row) + "\n")


# A line that a unit testbench prints only after one of its checks has
# failed. Every such testbench ends in $fatal once a check has failed, so the
# test is already lost and the simulation is stopped there. A mutant that
# prints none of these runs its test to the end.
FIRST_FAILURE = {
    "test-acc": r"^ERROR \d+: |^FAIL ",
    "test-axi": r"^ERROR \[\d+\] check failed: ",
    "test-cmd": r"^ERROR \[\d+\] check failed: ",
    "test-coord": r"^FAIL: |^FAIL ",
    "test-part": r"^ERROR: ",
    "test-pe-cluster": r"^ERROR cycle \d+: ",
    "test-rowcache": r"^\[\d+\] FAIL ",
    "test-sched": r"^ERROR \d+: ",
    "test-wb": r"^ERROR \d+: |^FAIL ",
    "test-window": r"^FAIL: |^FAIL ",
}

# Rough seconds of each test in a mutant copy on two cores, build included,
# from the last timed mutant step. Only the order of the work depends on
# them: the longest start first, so no core idles at the end.
COST = {
    "test-sched": 100, "test-window": 70, "test-part": 60,
    "test-pe-cluster": 55, "test-cmd": 50, "test-rowcache": 45,
    "test-acc": 25, "test-axi": 25, "test-wb": 25, "test-coord": 20,
    "test-pe-lane": 20,
}



def check_patterns(build, tests):
    """Keep the early stop only for a test whose unmutated log from make test
    or make coverage exists and contains no line its pattern matches, so a
    message of a passing run can never count as a kill."""
    for test in sorted(tests):
        if test not in FIRST_FAILURE:
            continue
        logs = [os.path.join(build, "logs", f"{test}.log"),
                os.path.join(build, "coverage", "logs", f"{test}.log")]
        log = next((path for path in logs if os.path.exists(path)), logs[0])
        reason = None
        if not os.path.exists(log):
            reason = f"no log of the unmutated test at {log}"
        else:
            pattern = re.compile(FIRST_FAILURE[test])
            with open(log, errors="replace") as handle:
                if any(pattern.search(line) for line in handle):
                    reason = "its pattern matches a line of the unmutated test's log"
        if reason:
            del FIRST_FAILURE[test]
            print(f"{test}: mutants run to the end, {reason}", flush=True)


BUILD_LINE = re.compile(r"^(\S*/)?verilator |^make .*hier_build")
RUN_LINE = re.compile(r"\+verilator\+rand\+reset|^\S*python3? dv/")


def copy_tree(work):
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in ["rtl", "dv", "tests", "scripts", "Makefile"]:
        if os.path.isdir(item):
            shutil.copytree(item, os.path.join(work, item))
        else:
            shutil.copy(item, work)


def apply_fault(work, path, number, old, new):
    """Replace the drawn line, found again by its text if it has moved."""
    target = os.path.join(work, path)
    with open(target) as handle:
        lines = handle.readlines()
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        found = [i for i, text in enumerate(lines) if text.strip() == old]
        if not found:
            return False
        index = min(found, key=lambda i: abs(i - index))
    line = lines[index]
    lines[index] = line.replace(line.strip(), new, 1)
    with open(target, "w") as handle:
        handle.writelines(lines)
    return True


def run_test(work, test, timeout):
    """Run the unit test in the copy. Returns the exit code (None on the
    wall-clock limit), the first failure line, and the build and run
    seconds."""
    pattern = re.compile(FIRST_FAILURE[test]) if test in FIRST_FAILURE else None
    # stdbuf keeps the simulator's output line-buffered through the pipe,
    # so a failure is seen when it is printed.
    command = ["stdbuf", "-oL", "-eL", "make", "--no-print-directory", test,
               "BUILD=build", "JOBS=2"]
    seconds = {"build": 0.0, "run": 0.0}
    phase = "build"
    first_failure = None
    start = time.monotonic()
    mark = start
    with open(os.path.join(work, "mutant.log"), "w") as log:
        process = subprocess.Popen(command, cwd=work, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True,
                                   errors="replace", start_new_session=True)
        expired = threading.Event()

        def expire():
            expired.set()
            os.killpg(process.pid, signal.SIGKILL)

        timer = threading.Timer(timeout, expire)
        timer.start()
        for line in process.stdout:
            log.write(line)
            now = time.monotonic()
            if RUN_LINE.search(line):
                step = "run"
            elif BUILD_LINE.search(line):
                step = "build"
            else:
                step = phase
            if step != phase:
                seconds[phase] += now - mark
                phase, mark = step, now
            if phase == "run" and pattern and pattern.search(line):
                first_failure = line.strip()
                log.write("mutants.py: stopped at the first failed check\n")
                os.killpg(process.pid, signal.SIGKILL)
                break
        process.stdout.close()
        code = process.wait()
        timer.cancel()
    seconds[phase] += time.monotonic() - mark
    if expired.is_set() and first_failure is None:
        code = None
    return code, first_failure, seconds


def run_one(row, timeout, build):
    ident, unit, path, number, _, old, new, test = row
    work = os.path.abspath(f"{build}/mutants/{ident}")
    copy_tree(work)
    if not apply_fault(work, path, number, old, new):
        return ident, "GONE", "drawn line no longer found"
    code, first_failure, seconds = run_test(work, test, timeout)
    times = f"build {seconds['build']:.0f} s, run {seconds['run']:.0f} s"
    if code is None:
        return ident, "TIMEOUT", f"wall-clock time-out, no kill ({times})"
    built = any(not name.endswith((".o", ".a", ".d", ".so", ".mk", ".h", ".cpp"))
                and os.access(os.path.join(d, name), os.X_OK)
                for d, _, names in os.walk(os.path.join(work, "build"))
                for name in names)
    if not built:
        return ident, "NOBUILD", f"mutant does not build ({times})"
    if first_failure:
        return ident, "KILLED", f"{test} at its first failure: {first_failure} ({times})"
    if code != 0:
        return ident, "KILLED", f"{test} ({times})"
    return ident, "SURVIVED", f"{test} ({times})"


def run_timed(row, timeout, build):
    start = time.monotonic()
    ident, status, note = run_one(row, timeout, build)
    return ident, status, f"{note}, {time.monotonic() - start:.0f} s in all"


def run(units, timeout, jobs, build):
    # Every copy shares the compiler cache of the main build, whose unit
    # testbenches are built from the same relative paths.
    os.environ.setdefault("CCACHE_DIR", os.path.abspath(f"{build}/ccache"))
    rows = [r for r in read_table() if r[1] in units]
    if not rows:
        print("FAIL: no mutant rows for the units given")
        return 1
    listed = {}
    if os.path.exists(SURVIVORS):
        with open(SURVIVORS) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    ident, reason = line.rstrip("\n").split("\t", 1)
                    listed[ident] = reason
    check_patterns(build, {r[7] for r in rows})
    # Listed survivors run their test in full, so they go first, then the
    # rest by the cost of their test.
    order = sorted(rows, key=lambda r: (r[0] not in listed, -COST.get(r[7], 600)))
    killed = 0
    failed = 0
    known = 0
    results = {}
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_timed, r, timeout, build) for r in order]
        for future in concurrent.futures.as_completed(futures):
            ident, status, note = future.result()
            results[ident] = (status, note)
            print(f"{ident} {status} {note}", flush=True)
    print("---- in table order")
    for row in rows:
        ident = row[0]
        status, note = results[ident]
        print(f"{ident} {status} {note}")
        if status == "KILLED":
            killed += 1
            if ident in listed:
                print(f"{ident} is listed as a survivor but was killed: "
                      "update the list")
                failed += 1
        elif status == "SURVIVED" and ident in listed:
            print(f"{ident} known survivor: {listed[ident]}")
            known += 1
        else:
            failed += 1
    print(f"mutant run time: {time.monotonic() - start:.0f} s with {jobs} at a time")
    print(f"known survivors (listed known issues): {known}")
    print(f"{killed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["draw", "run"])
    parser.add_argument("--units", default=",".join(UNITS))
    parser.add_argument("--seed", default="doeskin")
    parser.add_argument("--timeout", type=int, default=1800)
    # one mutant per core this process may run on, which taskset can limit
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--build", default="build")
    # draw only: rows added per unit from the lines changed since a revision
    parser.add_argument("--changed-since")
    parser.add_argument("--extra", type=int, default=0)
    args = parser.parse_args()
    units = [u for u in args.units.split(",") if u]
    if args.action == "draw":
        draw(units, args.seed, args.changed_since, args.extra)
        return 0
    return run(units, args.timeout, args.jobs, args.build)


if __name__ == "__main__":
    sys.exit(main())
