#!/usr/bin/env python3
# =============================================================================
# part_windows.py : throughput-tensor windows in, partition figures out
# =============================================================================
"""Write windows of the throughput tensors for the dsk_part testbench, and
compare the testbench's placements with the reference model's partition.

export: part_windows.py export OUT [--nnz N] [--windows M]
compare: part_windows.py compare WINDOWS PLACEMENTS
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from dsk_model import cases  # noqa: E402
from dsk_model import partition as pm  # noqa: E402
from dsk_model import traffic as tm  # noqa: E402
from dsk_model import window as wm  # noqa: E402

K = 128


def tensor_windows(tensor, nnz, count):
    job = cases.zipf_job(np.random.default_rng(1), tensor, nnz)
    windows = tm.level_windows(job, wm.PRODUCT, tm.C_LEVEL_RESET)
    return windows[:count]


def export(path, nnz, count):
    with open(path, "w") as out:
        selected = []
        for tensor in sorted(cases.ZIPF_TENSORS):
            for window in tensor_windows(tensor, nnz, count):
                selected.append((tensor, window))
        out.write("windows %d\n" % len(selected))
        for tensor, window in selected:
            out.write("window %d %d %d %d\n" % (window.nnz, window.rows, window.keys,
                                                 1 if window.number == 0 else 0))
            for row, key in zip(window.row_of, window.key_of):
                out.write("%d %d\n" % (row, key))
            for okey in window.row_keys:
                out.write("%d\n" % okey)
    print("wrote %d windows to %s" % (len(selected), path))


def read_windows(path):
    windows = []
    with open(path) as src:
        tokens = src.read().split()
    pos = 2
    count = int(tokens[1])
    for _ in range(count):
        nnz, rows, keys, first = (int(t) for t in tokens[pos + 1:pos + 5])
        pos += 5
        pairs = np.array(tokens[pos:pos + 2 * nnz], dtype=np.int64).reshape(nnz, 2)
        pos += 2 * nnz
        okeys = [int(t) for t in tokens[pos:pos + rows]]
        pos += rows
        windows.append({"nnz": nnz, "rows": rows, "keys": keys, "first": bool(first),
                        "row_of": pairs[:, 0], "key_of": pairs[:, 1], "okeys": okeys})
    return windows


def read_placements(path):
    result = []
    with open(path) as src:
        tokens = src.read().split()
    pos = 0
    while pos < len(tokens):
        assert tokens[pos] == "window", tokens[pos]
        rows, cycles, deadline, exact = (int(t) for t in tokens[pos + 2:pos + 6])
        pos += 6
        placement = np.array(tokens[pos:pos + rows], dtype=np.int64)
        pos += rows
        result.append({"placement": placement, "cycles": cycles, "deadline": deadline,
                       "exact": bool(exact)})
    return result


def compare(windows_path, placements_path):
    windows = read_windows(windows_path)
    placed = read_placements(placements_path)
    if len(placed) != len(windows):
        print("FAIL: %d placements for %d windows" % (len(placed), len(windows)))
        return 1
    cfg = wm.PRODUCT
    n = cfg.n_clusters
    row_cap = cfg.c_rows_cap(K)
    previous = {}
    previous_rows = [0] * n
    failures = 0
    balance_failures = 0
    mismatches = 0
    exact_windows = 0
    ratios = []
    print("%3s %5s %5s %5s %6s %6s %10s %10s %10s %6s %7s %s" % (
        "win", "nnz", "rows", "keys", "cycles", "dline", "F_hw", "F_model", "F_seed",
        "ratio", "busiest", "ok"))
    for index, (window, hw) in enumerate(zip(windows, placed)):
        if window["first"]:
            previous = {}
            previous_rows = [0] * n
        graph = pm.Graph(window["row_of"], window["key_of"], window["rows"], window["keys"])
        carried = [okey in previous for okey in window["okeys"]]
        affinity = [previous.get(okey, -1) for okey in window["okeys"]]
        model = pm.place_window(None, None, carried=carried, affinity=affinity,
                                previous_rows=previous_rows, n_clusters=n,
                                window_nnz=cfg.window_nnz, c_rows_cap=row_cap,
                                regs=pm.RESET_REGS, graph=graph)
        f_model = model["score"]
        f_hw = pm.score(graph, hw["placement"], n, pm.RESET_REGS)
        ok = pm.meets_objective(f_hw, f_model)
        ratio, applies = pm.balance(graph, hw["placement"], n)
        balance_ok = (not applies) or ratio <= 1.15
        failures += not ok
        balance_failures += not balance_ok
        if hw["exact"]:
            exact_windows += 1
            mismatches += not np.array_equal(hw["placement"], model["placement"])
        ratios.append(f_hw / f_model if f_model else 1.0)
        print("%3d %5d %5d %5d %6d %6d %10.1f %10.1f %10.1f %6.3f %7.3f %s%s" % (
            index, window["nnz"], window["rows"], window["keys"], hw["cycles"],
            hw["deadline"], f_hw, f_model, model["seed_score"], ratios[-1], ratio,
            "F" if ok else "f", "B" if balance_ok else ("b" if applies else "-")))
        previous = {okey: int(hw["placement"][row]) for row, okey in enumerate(window["okeys"])}
        previous_rows = list(np.bincount(hw["placement"], minlength=n))
    print("objective met in %d of %d windows (F_hw / F_model min %.3f), "
          "balance met in %d of %d" % (len(windows) - failures, len(windows), min(ratios),
                                       len(windows) - balance_failures, len(windows)))
    print("placements equal to the model in %d of %d uncut windows" % (
        exact_windows - mismatches, exact_windows))
    return 1 if failures or balance_failures or mismatches else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    ex = sub.add_parser("export")
    ex.add_argument("out")
    ex.add_argument("--nnz", type=int, default=20000)
    ex.add_argument("--windows", type=int, default=12)
    cmp_ = sub.add_parser("compare")
    cmp_.add_argument("windows")
    cmp_.add_argument("placements")
    args = parser.parse_args()
    if args.command == "export":
        export(args.out, args.nnz, args.windows)
        return 0
    return compare(args.windows, args.placements)


if __name__ == "__main__":
    sys.exit(main())
