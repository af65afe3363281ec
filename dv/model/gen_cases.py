#!/usr/bin/env python3
# =============================================================================
# gen_cases.py : write top-level case folders from the model
# =============================================================================

import argparse
import json
import sys

from dsk_model import build, cases, cases_random, partition, window


def stats(name, cfg):
    case = cases.case_by_name(name)
    state = case.build(cfg)
    job = state.counter_job
    windows = build.job_windows(job, state.cfg)
    summary = window.summary(windows)
    parts = partition.partition_job(windows, state.cfg, job.k)
    seed_scores = [p["seed_score"] for p in parts]
    scores = [p["score"] for p in parts]
    applies = [p["balance"] for p in parts if p["balance_applies"]]
    summary["partition"] = {
        "seed_score": window.stats(seed_scores),
        "score": window.stats(scores),
        "moves": window.stats([p["moves"] for p in parts]),
        "balance_windows": len(applies),
        "balance_max": max(applies) if applies else None,
        "balance_over": sum(1 for ratio in applies if ratio > 1.15),
        "balance_all": window.stats([p["balance"] for p in parts]),
    }
    summary["nnz_total"] = job.nnz
    summary["distinct_keys"] = int(len(set(job.ckeys().tolist())))
    summary["distinct_rows"] = int(len(set(job.okeys().tolist())))
    print(json.dumps(summary, indent=1))


def main():
    parser = argparse.ArgumentParser(description="Generate top-level test cases.")
    parser.add_argument("--out", default="build/top")
    parser.add_argument("--case", action="append", default=[])
    parser.add_argument("--list", action="store_true")
    parser.add_argument("--ci", action="store_true")
    parser.add_argument("--all", action="store_true")
    parser.add_argument("--small", action="store_true",
                        help="two clusters and 512-nonzero windows (-GN_CLUSTERS=2 -GWINDOW_NNZ=512)")
    parser.add_argument("--stats", metavar="NAME")
    parser.add_argument("--random", type=int, metavar="N",
                        help="with --list, the first N drawn cases of the random sweep")
    parser.add_argument("--random-start", type=int, default=0, metavar="M",
                        help="with --random, start at draw M")
    parser.add_argument("--profiles", action="store_true",
                        help="with --list, print each case's write response profile")
    args = parser.parse_args()

    cfg = window.PNR if args.small else window.PRODUCT
    registry = cases.registry()

    def selected(case):
        if not args.ci:
            return True
        return case.small_ci if args.small else case.ci

    if args.random is not None and not 0 <= args.random_start <= \
            args.random_start + args.random <= cases_random.DRAWS:
        parser.error("--random-start plus --random must lie within %d draws" % cases_random.DRAWS)
    if args.list and args.random is not None:
        for name, _, _ in cases_random.random_cases(args.random, args.random_start):
            print(name)
        return 0
    if args.list:
        for case in registry:
            if selected(case) and args.profiles:
                print(case.name, case.wr_profile or "-")
            elif selected(case):
                print(case.name)
        return 0
    if args.stats:
        stats(args.stats, cfg)
        return 0

    names = list(args.case)
    if args.all:
        names += [case.name for case in registry if selected(case)]
    if not names:
        parser.error("no case named")
    known = {case.name: case for case in registry}
    for name in names:
        case = known.get(name) or cases.random_case(name)
        if case is None:
            print("unknown case %s" % name, file=sys.stderr)
            return 2
        folder = case.build(cfg).write(args.out)
        print("wrote %s" % folder)
    return 0


if __name__ == "__main__":
    sys.exit(main())
