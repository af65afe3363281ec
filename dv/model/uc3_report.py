#!/usr/bin/env python3
# =============================================================================
# uc3_report.py : per-window partition report of top-level runs
# =============================================================================

import argparse
import json
import os
import re
import sys
from multiprocessing import Pool

import numpy as np

from dsk_model import build, cases
from dsk_model import partition as pm
from dsk_model import window as wm

BALANCE_LIMIT = 1.15
RECORD_FILE = "part_record.txt"
NONE = pm.NONE

CSR_LINE = re.compile(r"\bCSR\s+(?:0x)?([0-9a-fA-F]+)\s+(?:0x)?([0-9a-fA-F]+)\b")
IDLE_LINE = re.compile(r"^IDLE_CLUSTER job (\d+) cluster (\d+) active (\d+) busy (\d+) "
                       r"window (\d+) tail (\d+) bline (\d+) hold (\d+) drain (\d+) slot (\d+)$")
IDLE_FIELDS = ("busy", "window", "tail", "bline", "hold", "drain", "slot")
CNT_BASE = 0x100
CNT_ACTIVE = 1
CNT_IDLE = {"window": 18, "tail": 19, "bline": 20, "hold": 21, "drain": 22, "slot": 25}


class RecordError(Exception):
    pass


# -----------------------------------------------------------------------------
# Record of dsk_part's ports
# -----------------------------------------------------------------------------
class Window:
    def __init__(self):
        self.records = []
        self.row_info = {}
        self.directory = {}
        self.info = None
        self.out = None
        self.row_list = {}
        self.leave_list = {}


class Job:
    def __init__(self, number):
        self.number = number
        self.windows = []
        self.ended = None


def read_record(path):
    """Jobs of one run, each with its windows in the order dsk_part took them."""
    header = None
    jobs = [Job(0)]
    filling = {}
    pending = []
    listed = {}
    ended = False
    with open(path) as source:
        for line_no, text in enumerate(source, 1):
            fields = text.split()
            if not fields:
                continue
            kind, values = fields[0], fields[1:]
            try:
                if kind == "H":
                    header = (int(values[0]), int(values[1]))
                elif kind == "E":
                    ended = True
                elif kind in ("J", "R", "F"):
                    # a flush or reset abandons the windows not yet handed over
                    current = jobs[-1]
                    unfinished = any(w.out is None for w in current.windows)
                    if kind != "J" and unfinished and current.ended is None:
                        current.ended = "flush" if kind == "F" else "reset"
                    if kind != "F" and current.windows:
                        jobs.append(Job(len(jobs)))
                    filling = {}
                    pending = []
                    listed = {}
                elif kind == "T":
                    buf, index, row, key = (int(v) for v in values[:4])
                    window = filling.setdefault(buf, Window())
                    window.records.append((index, row, key))
                    if len(values) == 7:
                        okey = int(values[4], 16)
                        window.row_info[row] = (okey, int(values[5]), int(values[6]))
                        if not int(values[5]):
                            pending.append((window, row, okey))
                elif kind == "D":
                    okey, hit, cluster = int(values[0], 16), int(values[1]), int(values[2])
                    for position, (window, row, wanted) in enumerate(pending):
                        if wanted == okey:
                            window.directory[row] = (hit, cluster)
                            del pending[:position + 1]
                            break
                    else:
                        raise RecordError("directory answer for %x matches no row" % okey)
                elif kind == "W":
                    numbers = [int(v) for v in values]
                    buf = numbers[0]
                    window = filling.pop(buf, Window())
                    window.info = {
                        "buf": buf, "window": numbers[1], "nnz": numbers[2], "rows": numbers[3],
                        "keys": numbers[4], "cause": numbers[5], "last": numbers[6],
                        "has_prev": numbers[7], "c_rows_cap": numbers[8],
                        "regs": pm.Regs(alpha=numbers[9], lambda_cut=numbers[10],
                                        lambda_bal=numbers[11], cap=numbers[12],
                                        move_cost=numbers[13]),
                        "budget": numbers[14]}
                    jobs[-1].windows.append(window)
                elif kind == "O":
                    numbers = [int(v) for v in values]
                    buf, number = numbers[0], numbers[1]
                    n = header[0]
                    lists = numbers[2:2 + 3 * n]
                    stat = numbers[2 + 3 * n:]
                    match = [w for w in jobs[-1].windows
                             if w.info["buf"] == buf and w.info["window"] == number
                             and w.out is None]
                    if not match:
                        raise RecordError("hand-over of window %d matches no window taken"
                                          % number)
                    window = match[0]
                    window.out = {"rows": lists[0::3], "carried": lists[1::3],
                                  "leaving": lists[2::3], "stop": stat[0],
                                  "seed_levels": stat[1], "refine_passes": stat[2],
                                  "deadline": stat[3]}
                    listed[buf] = window
                elif kind == "L":
                    cluster, buf, leave, index, row = (int(v) for v in values)
                    window = listed.get(buf)
                    if window is None:
                        raise RecordError("list read of buffer %d before any hand-over" % buf)
                    lists = window.leave_list if leave else window.row_list
                    entry = lists.setdefault(cluster, {})
                    if entry.setdefault(index, row) != row:
                        raise RecordError("list %d entry %d read as %d and %d" % (
                            cluster, index, entry[index], row))
                else:
                    raise RecordError("unknown event %r" % kind)
            except (IndexError, ValueError, TypeError) as error:
                raise RecordError("%s line %d: %r (%s)" % (path, line_no, text.strip(), error))
            except RecordError as error:
                raise RecordError("%s line %d: %s" % (path, line_no, error))
    if header is None:
        raise RecordError("%s: no header line" % path)
    if not ended:
        raise RecordError("%s: record not closed (the simulation did not finish)" % path)
    return header, [job for job in jobs if job.windows]


# -----------------------------------------------------------------------------
# One window's graph, placement and context
# -----------------------------------------------------------------------------
def window_graph(window):
    info = window.info
    indices = [index for index, _, _ in window.records]
    if indices != list(range(info["nnz"])):
        raise RecordError("window %d: tap indices are not 0 to %d in order" % (
            info["window"], info["nnz"] - 1))
    row_of = [row for _, row, _ in window.records]
    key_of = [key for _, _, key in window.records]
    if sorted(window.row_info) != list(range(info["rows"])):
        raise RecordError("window %d: %d rows opened on the tap, %d in the window" % (
            info["window"], len(window.row_info), info["rows"]))
    if (max(row_of) + 1 if row_of else 0) != info["rows"] or \
            len(set(key_of)) != info["keys"] or (max(key_of) + 1 if key_of else 0) != info["keys"]:
        raise RecordError("window %d: row or key ids do not match the window's counts" %
                          info["window"])
    return row_of, key_of


def window_placement(window, n):
    """Row list of each cluster as dsk_sched read it."""
    info = window.info
    out = window.out
    place = [NONE] * info["rows"]
    for cluster in range(n):
        entries = window.row_list.get(cluster, {})
        for index in range(out["rows"][cluster]):
            if index not in entries:
                raise RecordError("window %d: entry %d of cluster %d's row list never read" % (
                    info["window"], index, cluster))
            row = entries[index]
            if not 0 <= row < info["rows"] or place[row] != NONE:
                raise RecordError("window %d: row %d listed twice or out of range" % (
                    info["window"], row))
            place[row] = cluster
    if NONE in place:
        raise RecordError("window %d: row %d in no row list" % (info["window"],
                                                               place.index(NONE)))
    return place


def list_errors(window, place, affinity, n):
    """Kept rows head each row list and leaving rows name their old cluster."""
    out = window.out
    errors = []
    for cluster in range(n):
        entries = window.row_list.get(cluster, {})
        kept = [entries[i] for i in range(out["carried"][cluster])]
        wrong = [row for row in kept if affinity[row] != cluster]
        expected = sum(1 for row, c in enumerate(place) if c == cluster and affinity[row] == c)
        if wrong or expected != len(kept):
            errors.append("cluster %d: %d kept rows listed, %d rows stay on their affinity%s" % (
                cluster, len(kept), expected,
                ", first wrong row %d" % wrong[0] if wrong else ""))
        leaving = window.leave_list.get(cluster, {})
        got = sorted(leaving.get(i, -1) for i in range(out["leaving"][cluster]))
        want = sorted(row for row, c in enumerate(place)
                      if affinity[row] == cluster and c != cluster)
        if got != want:
            errors.append("cluster %d: leaving list %s, expected %s" % (cluster, got[:4],
                                                                         want[:4]))
    return errors


def job_windows(job, n):
    """Scoring inputs of every handed-over window of a job."""
    items = []
    previous_place = None
    previous_rows = [0] * n
    for window in job.windows:
        if window.out is None:
            break
        info = window.info
        row_of, key_of = window_graph(window)
        place = window_placement(window, n)
        carried = []
        affinity = []
        for row in range(info["rows"]):
            okey, carry, prev_row = window.row_info[row]
            if carry:
                if previous_place is None or not 0 <= prev_row < len(previous_place):
                    raise RecordError("window %d: carried row %d has no previous row %d" % (
                        info["window"], row, prev_row))
                carried.append(True)
                affinity.append(previous_place[prev_row])
            else:
                hit, cluster = window.directory.get(row, (0, 0))
                carried.append(False)
                affinity.append(cluster if hit else NONE)
        items.append({
            "window": info["window"], "nnz": info["nnz"], "rows": info["rows"],
            "keys": info["keys"], "row_of": row_of, "key_of": key_of, "place": place,
            "carried": carried, "affinity": affinity, "previous_rows": list(previous_rows),
            "c_rows_cap": info["c_rows_cap"], "regs": info["regs"], "stat": window.out,
            "okeys": [window.row_info[row][0] for row in range(info["rows"])],
            "list_errors": list_errors(window, place, affinity, n)})
        previous_place = place
        previous_rows = list(window.out["rows"])
    return items


def score_window(args):
    item, n, window_nnz = args
    graph = pm.Graph(item["row_of"], item["key_of"], item["rows"], item["keys"])
    regs = item["regs"]
    model = pm.place_window(None, None, carried=item["carried"], affinity=item["affinity"],
                            previous_rows=item["previous_rows"], n_clusters=n,
                            window_nnz=window_nnz, c_rows_cap=item["c_rows_cap"], regs=regs,
                            graph=graph, seed="heaviest")
    f_hw = pm.score(graph, item["place"], n, regs)
    ratio, applies = pm.balance(graph, item["place"], n)
    return {"window": item["window"], "nnz": item["nnz"], "rows": item["rows"],
            "keys": item["keys"], "carried": sum(item["carried"]),
            "moved": sum(1 for row, c in enumerate(item["place"])
                         if item["carried"][row] and item["affinity"][row] != c),
            "f_hw": f_hw, "f_model": model["score"], "f_seed": model["seed_score"],
            "objective_ok": pm.meets_objective(f_hw, model["score"]),
            "busiest": ratio, "applies": applies,
            "balance_ok": (not applies) or ratio <= BALANCE_LIMIT,
            "model_busiest": model["balance"], "stop": item["stat"]["stop"],
            "levels": item["stat"]["seed_levels"], "passes": item["stat"]["refine_passes"],
            "deadline": item["stat"]["deadline"], "list_errors": item["list_errors"]}


def gap(f_hw, f_model):
    if f_model:
        return (f_hw - f_model) / abs(f_model)
    return 0.0 if f_hw >= 0 else float("-inf")


# -----------------------------------------------------------------------------
# Hardware windows against the model's window split
# -----------------------------------------------------------------------------
def first_seen(ids):
    labels = {}
    return [labels.setdefault(value, len(labels)) for value in ids]


def model_split(folder):
    with open(os.path.join(folder, "expect.json")) as source:
        expect = json.load(source)
    cfg = wm.Config(**expect["config"])
    state = cases.case_by_name(expect["case"]).build(cfg)
    return [build.job_windows(job, state.cfg) for job in state.jobs if job.nnz]


def compare_split(recorded_jobs, model_jobs):
    """First difference of each window, or an empty list."""
    differences = []
    if len(recorded_jobs) != len(model_jobs):
        return ["%d jobs with windows recorded, %d in the model" % (
            len(recorded_jobs), len(model_jobs))]
    for number, (items, windows) in enumerate(zip(recorded_jobs, model_jobs)):
        if len(items) != len(windows):
            differences.append("job %d: %d windows recorded, %d in the model" % (
                number, len(items), len(windows)))
        for item, window in zip(items, windows):
            where = "job %d window %d" % (number, item["window"])
            if item["nnz"] != window.nnz:
                differences.append("%s: %d nonzeros, model %d" % (where, item["nnz"],
                                                                 window.nnz))
                continue
            rows = first_seen(item["row_of"])
            keys = first_seen(item["key_of"])
            okeys = [item["okeys"][row] for row in sorted(set(item["row_of"]),
                                                           key=item["row_of"].index)]
            for n in range(window.nnz):
                if rows[n] != window.row_of[n] or keys[n] != window.key_of[n]:
                    differences.append("%s: nonzero %d in row %d key %d, model row %d key %d" % (
                        where, n, rows[n], keys[n], window.row_of[n], window.key_of[n]))
                    break
            else:
                if okeys != [int(k) for k in window.row_keys]:
                    differences.append("%s: output keys of the rows differ" % where)
                carried = [item["carried"][row] for row in sorted(set(item["row_of"]),
                                                                  key=item["row_of"].index)]
                if carried != [bool(c) for c in window.carried]:
                    differences.append("%s: carried rows differ from the model's" % where)
    return differences


# -----------------------------------------------------------------------------
# Per-cluster idle counts against the counters read by the script
# -----------------------------------------------------------------------------
def read_idle(folder):
    """IDLE_CLUSTER lines of the last job, and the counters read after it."""
    clusters = {}
    csr = {}
    with open(os.path.join(folder, "sim.log"), errors="replace") as source:
        for text in source:
            match = IDLE_LINE.match(text.strip())
            if match:
                values = [int(v) for v in match.groups()]
                job, cluster = values[0], values[1]
                clusters.setdefault(job, {})[cluster] = dict(
                    zip(("active",) + IDLE_FIELDS, values[2:]))
                continue
            match = CSR_LINE.search(text)
            if match:
                csr[int(match.group(1), 16)] = int(match.group(2), 16)
    if not clusters:
        raise RecordError("%s: no IDLE_CLUSTER line in sim.log" % folder)
    last = clusters[max(clusters)]
    return [last[c] for c in sorted(last)], csr


def counter(csr, index):
    low = csr.get(CNT_BASE + 8 * index)
    high = csr.get(CNT_BASE + 8 * index + 4)
    if low is None or high is None:
        return None
    return high << 32 | low


def idle_report(folder, out):
    clusters, csr = read_idle(folder)
    name = os.path.basename(os.path.normpath(folder))
    active = clusters[0]["active"]
    print("%s: cluster-cycles of ACTIVE (%d cycles) by state, per cluster" % (name, active),
          file=out)
    print("%-8s %9s %9s %9s %9s %9s %9s %9s" % (("cluster",) + tuple(
        "IDLE_" + f.upper() if f != "busy" else "BUSY" for f in IDLE_FIELDS)), file=out)
    for number, entry in enumerate(clusters):
        print("%-8d %s" % (number, " ".join("%9d" % entry[f] for f in IDLE_FIELDS)), file=out)
    errors = []
    for number, entry in enumerate(clusters):
        if sum(entry[f] for f in IDLE_FIELDS) != entry["active"]:
            errors.append("cluster %d: states sum to %d, ACTIVE %d" % (
                number, sum(entry[f] for f in IDLE_FIELDS), entry["active"]))
    read = counter(csr, CNT_ACTIVE)
    if read is None:
        errors.append("ACTIVE not read by the script")
    elif read != active:
        errors.append("ACTIVE read %d, per-cluster count %d" % (read, active))
    for field, index in CNT_IDLE.items():
        read = counter(csr, index)
        total = sum(entry[field] for entry in clusters)
        if read is None:
            errors.append("IDLE_%s not read by the script" % field.upper())
        elif read != total:
            errors.append("IDLE_%s read %d, sum over clusters %d" % (field.upper(), read, total))
    for error in errors:
        print("ERROR: %s: %s" % (name, error), file=out)
    return clusters, errors


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def print_windows(name, results, out):
    print("%s: F in objective units, gap = (F_hw - F_model) / |F_model|, "
          "F_seed the model's own seed, 1r a row above the mean load" % name, file=out)
    print("%6s %5s %4s %4s %4s %4s %10s %10s %10s %8s %7s %3s %2s %3s %4s %6s  %s" % (
        "window", "nnz", "rows", "keys", "carr", "move", "F_hw", "F_model", "F_seed", "gap",
        "busiest", "1r", "st", "lvl", "pass", "TD", "targets"), file=out)
    for r in results:
        print("%6d %5d %4d %4d %4d %4d %10.1f %10.1f %10.1f %8.3f %7.3f %3s %2d %3d %4d %6d  "
              "%s %s" % (
                  r["window"], r["nnz"], r["rows"], r["keys"], r["carried"], r["moved"],
                  r["f_hw"], r["f_model"], r["f_seed"], gap(r["f_hw"], r["f_model"]),
                  r["busiest"], "n" if r["applies"] else "y", r["stop"], r["levels"],
                  r["passes"], r["deadline"], "objective" if r["objective_ok"] else "OBJECTIVE-MISS",
                  "-" if not r["applies"] else ("balance" if r["balance_ok"] else "BALANCE-MISS")),
              file=out)


def summarize(name, results):
    applies = [r for r in results if r["applies"]]
    worst_gap = min(results, key=lambda r: gap(r["f_hw"], r["f_model"])) if results else None
    worst_balance = max(applies, key=lambda r: r["busiest"]) if applies else None
    return {
        "case": name,
        "windows": len(results),
        "objective_met": sum(r["objective_ok"] for r in results),
        "balance_applies": len(applies),
        "balance_met": sum(r["balance_ok"] for r in applies),
        "worst_gap": gap(worst_gap["f_hw"], worst_gap["f_model"]) if worst_gap else None,
        "worst_gap_window": worst_gap["window"] if worst_gap else None,
        "worst_busiest": worst_balance["busiest"] if worst_balance else None,
        "worst_busiest_window": worst_balance["window"] if worst_balance else None,
        "list_errors": sum(len(r["list_errors"]) for r in results),
    }


def summary_line(s):
    text = "%s: objective met in %d of %d windows (worst gap %s at window %s), " % (
        s["case"], s["objective_met"], s["windows"],
        "%.3f" % s["worst_gap"] if s["worst_gap"] is not None else "-", s["worst_gap_window"])
    if s["balance_applies"]:
        text += "balance met in %d of %d windows where it applies (worst %.3f at window %d)" % (
            s["balance_met"], s["balance_applies"], s["worst_busiest"],
            s["worst_busiest_window"])
    else:
        text += "balance applies in no window (a row above the mean load in each)"
    return text


def passed(folder):
    try:
        with open(os.path.join(folder, "sim.log"), errors="replace") as source:
            return any(text.strip() == "TB PASS" for text in source)
    except OSError:
        return False


def report_case(folder, jobs_pool, compare, out):
    name = os.path.basename(os.path.normpath(folder))
    problems = []
    if not passed(folder):
        raise RecordError("%s: sim.log has no TB PASS line" % name)
    header, jobs = read_record(os.path.join(folder, RECORD_FILE))
    n, window_nnz = header
    recorded = []
    for job in jobs:
        recorded.append(job_windows(job, n))
        if job.ended is not None:
            problems.append("job %d ended by %s, %d windows handed over" % (
                job.number, job.ended, len(recorded[-1])))
    items = [item for job_items in recorded for item in job_items]
    if not items:
        raise RecordError("%s: no window was handed over" % name)
    if compare:
        problems += compare_split(recorded, model_split(folder))
    with Pool(jobs_pool) as pool:
        results = pool.map(score_window, [(item, n, window_nnz) for item in items],
                           chunksize=4)
    print_windows(name, results, out)
    for r in results:
        for error in r["list_errors"]:
            problems.append("window %d lists: %s" % (r["window"], error))
    summary = summarize(name, results)
    print(summary_line(summary), file=out)
    for problem in problems:
        print("ERROR: %s: %s" % (name, problem), file=out)
    summary["problems"] = problems
    return summary, results


def main():
    parser = argparse.ArgumentParser(description="Use-case-3 partition report of top-level "
                                     "runs recorded with +part_record.")
    parser.add_argument("folders", nargs="+", help="case folders holding %s" % RECORD_FILE)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--compare", action="store_true",
                        help="check the recorded windows against the model's window split")
    parser.add_argument("--idle", action="store_true",
                        help="print the per-cluster idle counts of each run")
    parser.add_argument("--no-targets", action="store_true",
                        help="print the targets without failing on a missed one")
    parser.add_argument("--json", help="write the summaries and windows to this file")
    args = parser.parse_args()

    failed = False
    summaries = []
    everything = {}
    for folder in args.folders:
        try:
            if args.idle:
                _, errors = idle_report(folder, sys.stdout)
                failed |= bool(errors)
                continue
            summary, results = report_case(folder, args.jobs, args.compare, sys.stdout)
        except (RecordError, OSError, KeyError) as error:
            print("ERROR: %s" % error)
            failed = True
            continue
        summaries.append(summary)
        everything[summary["case"]] = {"summary": summary, "windows": results}
        failed |= bool(summary["problems"])
        if not args.no_targets:
            failed |= summary["objective_met"] != summary["windows"]
            failed |= summary["balance_met"] != summary["balance_applies"]
    if summaries:
        print("use case 3, per window: F_hw at least F_model - 0.1 x |F_model|, busiest "
              "cluster at most %.2f x mean load where no row exceeds the mean" % BALANCE_LIMIT)
        for summary in summaries:
            print(summary_line(summary))
    if args.json:
        with open(args.json, "w") as sink:
            json.dump(everything, sink, indent=1, default=str)
    print("uc3_report: %s" % ("FAIL" if failed else "PASS"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
