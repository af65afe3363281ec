#!/usr/bin/env python3
# =============================================================================
# part_windows.py : dsk_part test windows, reference check and report
# =============================================================================
"""Write the window scripts that tb_dsk_part plays, and check its results.

  part_windows.py uc3 OUT [--ci] [--small]     use-case-3 sample
  part_windows.py directed OUT [--small]       directed and random windows
  part_windows.py check SCRIPT RESULTS [--uc3] [--log LOG]
  part_windows.py rounds SCRIPT RESULTS        objective by refinement round

A script is a token file. The testbench reads it item by item:

  job K PROD_LOG2 C_LINES C_ROWS_CAP C_ROWS_LEVEL
  regs ALPHA LAMBDA_CUT LAMBDA_B BUDGET CAP YIELD MOVE_COST
  dir COUNT, then COUNT lines OKEY CLUSTER (the resident-row directory)
  compute MODE (clusters issue one operation per cycle with MODE 0, one
      per c_lines cycles with MODE 1, nothing with MODE 2 until the job
      ends)
  port LINES ROW_LINES (the next window misses LINES B lines of rows of
      ROW_LINES lines from the cycle its result is taken; the port returns
      one per cycle, the oldest window first, and the row cache shows the
      lines of rows that hold one of its 32 MSHRs as fetched and the others
      as still to fetch)
  window NAME NNZ ROWS KEYS LAST FILL EVENT ARG, then NNZ lines ROW KEY
      and ROWS lines OKEY CARRY PREV_ROW
  end

FILL 0 fills a window after the result of the one before has been read,
FILL 1 fills it as soon as the one before has been taken. EVENT is none,
yield (compute waiting ARG cycles after refinement starts), stop or reset
(ARG cycles after the window is taken, sweeping the phases when ARG is -1),
or stop_held, flush_held or reset_held (ARG cycles into the refinement of
the window before, while the build engine holds this one; both are
dropped).
"""

import argparse
import os
import random
import sys
from dataclasses import dataclass, field

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, HERE)

from dsk_model import cases  # noqa: E402
from dsk_model import partition as pm  # noqa: E402
from dsk_model import traffic as tm  # noqa: E402
from dsk_model import window as wm  # noqa: E402

from dsk_model import part_ref  # noqa: E402

K_UC3 = 128
UC3_NNZ = 20000
UC3_WINDOWS = {"flat": 12, "full": 12, "reuse": 10}
UC3_CI_WINDOWS = 2
BALANCE_LIMIT = 1.15
EVENTS = ("none", "yield", "stop", "reset", "stop_held", "flush_held", "reset_held")
PASS_LIMIT = 400
BUDGET_RESET = 0x2000
NONE = -1


# -----------------------------------------------------------------------------
# Script items
# -----------------------------------------------------------------------------
@dataclass
class Job:
    k: int
    prod_log2: int
    c_lines: int
    c_rows_cap: int
    c_rows_level: int


@dataclass
class Window:
    name: str
    row_of: list
    key_of: list
    okeys: list
    carry: list
    prev_row: list
    last: bool = False
    fill: int = 0
    event: str = "none"
    arg: int = 0

    @property
    def nnz(self):
        return len(self.row_of)

    @property
    def rows(self):
        return len(self.okeys)

    @property
    def keys(self):
        return (max(self.key_of) + 1) if self.key_of else 0

    def graph(self):
        return pm.Graph(self.row_of, self.key_of, self.rows, self.keys)


def job_of(k, prod_log2=0, c_level=4, acc_lines=512):
    c_lines = -(-k // 16)
    cap = acc_lines // c_lines
    return Job(k, prod_log2, c_lines, cap, cap * c_level // 8)


class Script:
    """Window script writer; keeps the carry state of the current job."""

    def __init__(self, n_clusters, window_nnz):
        self.n = n_clusters
        self.window_nnz = window_nnz
        self.lines = []
        self.previous = {}
        self.next_okey = 1000
        self.count = 0

    def fresh(self, count):
        okeys = list(range(self.next_okey, self.next_okey + count))
        self.next_okey += count
        return okeys

    def job(self, k=128, prod_log2=0, c_level=4, c_rows_cap=None):
        job = job_of(k, prod_log2=prod_log2, c_level=c_level)
        if c_rows_cap is not None:
            job = Job(job.k, job.prod_log2, job.c_lines, c_rows_cap,
                      c_rows_cap * c_level // 8)
        self.lines.append("job %d %d %d %d %d" % (job.k, job.prod_log2, job.c_lines,
                                                   job.c_rows_cap, job.c_rows_level))
        self.previous = {}
        self.current = job
        return job

    def regs(self, regs=pm.RESET_REGS, yield_en=0, budget=None):
        budget = BUDGET_RESET if budget is None else budget
        self.lines.append("regs %d %d %d %d %d %d %d" % (
            regs.alpha, regs.lambda_cut, regs.lambda_bal, budget, regs.cap, yield_en,
            regs.move_cost))

    def directory(self, entries):
        self.lines.append("dir %d" % len(entries))
        for okey, cluster in sorted(entries.items()):
            self.lines.append("%d %d" % (okey, cluster))

    def compute(self, mode):
        self.lines.append("compute %d" % mode)

    def port(self, lines, row_lines):
        self.lines.append("port %d %d" % (lines, row_lines))

    def window(self, name, stream, last=False, fill=0, event="none", arg=0):
        """stream: (okey, key label) per nonzero in arrival order."""
        assert 0 < len(stream) <= self.window_nnz, (name, len(stream))
        assert event in EVENTS
        row_id = {}
        key_id = {}
        row_of = []
        key_of = []
        okeys = []
        for okey, key in stream:
            if okey not in row_id:
                row_id[okey] = len(okeys)
                okeys.append(okey)
            if key not in key_id:
                key_id[key] = len(key_id)
            row_of.append(row_id[okey])
            key_of.append(key_id[key])
        assert len(okeys) <= self.n * self.current.c_rows_level, (name, len(okeys))
        carry = [int(okey in self.previous) for okey in okeys]
        prev_row = [self.previous.get(okey, 0) for okey in okeys]
        window = Window(name, row_of, key_of, okeys, carry, prev_row, last, fill, event, arg)
        self.lines.append("window %s %d %d %d %d %d %s %d" % (
            name, window.nnz, window.rows, window.keys, int(last), fill, event, arg))
        for row, key in zip(row_of, key_of):
            self.lines.append("%d %d" % (row, key))
        for okey, c, p in zip(okeys, carry, prev_row):
            self.lines.append("%d %d %d" % (okey, c, p))
        # A stopped or reset window ends the job's chain of carried rows.
        self.previous = {} if event in ("stop", "reset") + HELD_EVENTS else dict(row_id)
        self.count += 1
        return window

    def write(self, path):
        with open(path, "w") as out:
            out.write("\n".join(self.lines + ["end"]) + "\n")
        print("wrote %d windows to %s" % (self.count, path))


# -----------------------------------------------------------------------------
# Script reader
# -----------------------------------------------------------------------------
def read_script(path):
    """Items in order: ("job", Job), ("regs", dict), ("dir", dict),
    ("compute", mode), ("port", (lines, row_lines)), ("window", Window)."""
    with open(path) as src:
        tokens = src.read().split()
    pos = 0
    items = []
    while pos < len(tokens):
        word = tokens[pos]
        if word == "end":
            break
        if word == "job":
            items.append(("job", Job(*(int(t) for t in tokens[pos + 1:pos + 6]))))
            pos += 6
        elif word == "regs":
            names = ("alpha", "lambda_cut", "lambda_bal", "budget", "cap", "yield_en",
                     "move_cost")
            items.append(("regs", dict(zip(names, (int(t) for t in tokens[pos + 1:pos + 8])))))
            pos += 8
        elif word == "dir":
            count = int(tokens[pos + 1])
            pos += 2
            entries = {}
            for _ in range(count):
                entries[int(tokens[pos])] = int(tokens[pos + 1])
                pos += 2
            items.append(("dir", entries))
        elif word == "compute":
            items.append(("compute", int(tokens[pos + 1])))
            pos += 2
        elif word == "port":
            items.append(("port", (int(tokens[pos + 1]), int(tokens[pos + 2]))))
            pos += 3
        elif word == "window":
            name = tokens[pos + 1]
            nnz, rows, _keys, last, fill = (int(t) for t in tokens[pos + 2:pos + 7])
            event = tokens[pos + 7]
            arg = int(tokens[pos + 8])
            pos += 9
            pairs = [int(t) for t in tokens[pos:pos + 2 * nnz]]
            pos += 2 * nnz
            rowinfo = [int(t) for t in tokens[pos:pos + 3 * rows]]
            pos += 3 * rows
            items.append(("window", Window(name, pairs[0::2], pairs[1::2], rowinfo[0::3],
                                           rowinfo[1::3], rowinfo[2::3], bool(last), fill,
                                           event, arg)))
        else:
            raise ValueError("script token %r at %d" % (word, pos))
    return items


def read_results(path):
    """Per played window: name, status figures and the cluster of each row."""
    results = []
    with open(path) as src:
        lines = src.read().split("\n")
    current = None
    for line in lines:
        words = line.split()
        if not words:
            continue
        if words[0] == "result":
            current = {"name": words[1], "rows": int(words[2]), "stats": {}, "place": [],
                       "aborted": False}
            results.append(current)
        elif words[0] == "aborted":
            results.append({"name": words[1], "aborted": True, "stats": {}, "place": []})
            current = None
        elif words[0] == "stat":
            current["stats"][words[1]] = int(words[2])
        elif words[0] == "bound":
            current.setdefault("bounds", []).append([int(w) for w in words[1:]])
        elif words[0] == "place":
            current["place"].extend(int(w) for w in words[1:])
        elif words[0] == "endresult":
            current = None
        else:
            raise ValueError("result line %r" % line)
    return results


# -----------------------------------------------------------------------------
# Use-case-3 sample
# -----------------------------------------------------------------------------
def uc3_windows(tensor, count):
    job = cases.zipf_job(np.random.default_rng(1), tensor, UC3_NNZ)
    return tm.level_windows(job, wm.PRODUCT, tm.C_LEVEL_RESET)[:count]


def model_chain(windows, n_clusters, window_nnz, c_rows_cap):
    """F_model of each window along the model's own placements."""
    previous = {}
    previous_rows = [0] * n_clusters
    scores = []
    for window in windows:
        graph = pm.Graph.of_window(window)
        carried = [okey in previous for okey in window.row_keys]
        affinity = [previous.get(okey, NONE) for okey in window.row_keys]
        result = pm.place_window(None, None, carried=carried, affinity=affinity,
                                 previous_rows=previous_rows, n_clusters=n_clusters,
                                 window_nnz=window_nnz, c_rows_cap=c_rows_cap,
                                 graph=graph, seed="heaviest")
        scores.append(result["score"])
        previous = {okey: int(result["placement"][row])
                    for row, okey in enumerate(window.row_keys)}
        previous_rows = result["rows_per_cluster"]
    return scores


def uc3_script(path, ci):
    script = Script(8, 2048)
    fmodel = []
    for tensor in sorted(UC3_WINDOWS):
        count = UC3_CI_WINDOWS if ci else UC3_WINDOWS[tensor]
        windows = uc3_windows(tensor, count)
        job = script.job(K_UC3)
        script.regs()
        script.compute(1)
        for index, window in enumerate(windows):
            stream = [(window.row_keys[r], k) for r, k in zip(window.row_of, window.key_of)]
            script.window("%s_w%02d" % (tensor, index), stream, fill=1)
        scores = model_chain(windows, 8, 2048, job.c_rows_cap)
        fmodel += ["%s_w%02d %.3f" % (tensor, i, s) for i, s in enumerate(scores)]
    if not ci:
        hot_rows(script, random.Random(0x9A27), 8, 2048)
    script.write(path)
    with open(path + ".fmodel", "w") as out:
        out.write("\n".join(fmodel) + "\n")
    print("F_model along the model's own placements in %s.fmodel" % path)


# -----------------------------------------------------------------------------
# Directed and random windows
# -----------------------------------------------------------------------------
def zipf_pick(rng, n, skew):
    return min(int(n * rng.random() ** skew), n - 1)


def random_stream(rng, okeys, nnz, key_pool, row_skew, key_skew, key_base=0):
    rows = len(okeys)
    stream = []
    for i in range(nnz):
        row = i if (i < rows and nnz >= rows) else zipf_pick(rng, rows, row_skew)
        stream.append((okeys[row], key_base + zipf_pick(rng, key_pool, key_skew)))
    rng.shuffle(stream)
    return stream


def hot_rows(s, rng, n, w, count=6):
    """DR-20: four hot rows of 120 nonzeros recur in every window of 1,024
    nonzeros with 252 light rows, at k = 128."""
    s.job(128)
    s.regs()
    s.compute(1)
    hot = s.fresh(4)
    scale = w / 2048.0
    hot_degree = max(1, int(120 * scale))
    light_rows = min(max(n, int(252 * scale)), n * 32 - 4)
    for index in range(count):
        fresh = s.fresh(light_rows)
        stream = [(okey, rng.randrange(int(256 * scale) or 1)) for okey in hot
                  for _ in range(hot_degree)]
        total = int(1024 * scale)
        for i in range(total - len(stream)):
            okey = fresh[i] if i < light_rows else fresh[rng.randrange(light_rows)]
            stream.append((okey, rng.randrange(int(256 * scale) or 1)))
        rng.shuffle(stream)
        s.window("hot_rows_%d" % index, stream, fill=1)


DR26_HEAVY = 276
DR26_LIGHT = 236
DR26_DEGREE = 24
DR26_FILL = 11


def dr26_stream(s, n, w):
    """Design review DR-26: loads 276 and 236 on clusters 0 and 1, the
    others at the mean, and rows 0 and 1 of 24 nonzeros on cluster 0. Half
    the keys of each row are held on cluster 0 and half on cluster 1 by two
    filler nonzeros each, so a move between the two is neutral in cut. The
    filler rows have at most 11 nonzeros on keys of their own, so none of
    them moves, and every row is placed by a directory hit. Returns the
    stream and the directory."""
    mean = w // n
    loads = [DR26_HEAVY, DR26_LIGHT] + [mean] * (n - 2)
    assert sum(loads) == w
    heavy = s.fresh(2)
    stream = []
    directory = {okey: 0 for okey in heavy}
    held = {0: [], 1: []}
    key = 0
    for okey in heavy:
        for index in range(DR26_DEGREE):
            stream.append((okey, key))
            held[index % 2].extend([key, key])
            key += 1
    for cluster, load in enumerate(loads):
        edges = list(held.get(cluster, []))
        if cluster == 0:
            load -= 2 * DR26_DEGREE
        while len(edges) < load:
            edges.append(key)
            key += 1
        rows = s.fresh(-(-load // DR26_FILL))
        for row_index, okey in enumerate(rows):
            directory[okey] = cluster
        # shared keys alternate between rows, so no row holds both filler
        # nonzeros of one key
        for index, edge_key in enumerate(edges):
            stream.append((rows[index % len(rows)], edge_key))
    return stream, directory


def dr26_case(s, n, w):
    """A small last window first, which the held compute side keeps queued,
    so that no cluster waits while the neutral window refines."""
    s.job(128)
    s.regs(budget=0xFFFF)
    s.compute(2)
    queue = random_stream(random.Random(0xD26), s.fresh(n * 2), n * 4, n * 2, 1.0, 1.5)
    s.window("dr26_queue", queue, last=True)
    stream, directory = dr26_stream(s, n, w)
    s.directory(directory)
    s.window("dr26_neutral", stream, last=True)
    s.directory({})



# Degree of the busy cluster's queued row, in products, for the hand-over
# windows of each build (N_CLUSTERS: early hand-over, late hand-over). With
# k = 128 each product takes eight cycles, so the older window's deadline
# lies eight cycles per product after its take, and the time left to the
# waiting window falls by one a cycle.
DR24_BUSY = {8: (270, 305), 2: (265, 297)}
HELD_EVENTS = ("stop_held", "flush_held", "reset_held")


def dr24_sequence(s, n, w, tag, busy, event="none", arg=0):
    """A busy cluster and an idle one, then an older window that refines
    and a waiting window that the build engine holds.

    The held compute side keeps a row of BUSY products on cluster 0 and a
    small window behind it, so the older window gets a deadline from the
    oldest compute-side window. Every row of the older window is a
    directory hit on cluster 0, and with LAMBDA_BAL at 0 no row moves, so
    the other clusters stay idle and the waiting window is needed when
    cluster 0 has issued the windows ahead. The compute side starts to
    issue when the older window is taken. The waiting window has as many
    rows as the C-row level allows, and is built and scattered before the
    older window's first round ends."""
    rng = random.Random("dr24 %s %d" % (tag, n))
    s.job(128)
    s.regs(pm.Regs(lambda_bal=0), budget=0xFFFF)
    busy_row = s.fresh(1)[0]
    queue_row = s.fresh(1)[0]
    older_rows = s.fresh(6 * n)
    s.directory(dict([(busy_row, 0), (queue_row, 0)] + [(okey, 0) for okey in older_rows]))
    s.compute(2)
    s.window("%s_busy" % tag, [(busy_row, rng.randrange(w // 8)) for _ in range(busy)])
    s.window("%s_queue" % tag, [(queue_row, rng.randrange(w // 8)) for _ in range(4)], fill=1)
    s.window("%s_older" % tag, random_stream(rng, older_rows, w, w // 8, 1.0, 1.5), fill=1)
    s.compute(1)
    s.window("%s_waiting" % tag,
             random_stream(rng, s.fresh(32 * n), (7 * w) // 16, w // 8, 1.0, 1.5), fill=1,
             event=event, arg=arg)
    s.directory({})


def dr24_handover(s, n, w):
    """Design review DR-24, hand-over stop. In dr24_hand_early the waiting
    window is short of time at the end of the first round. In
    dr24_hand_built it still has time there once its build and scatter,
    which the engine has finished, are not counted, and it is handed the
    lanes one pass later."""
    early, built = DR24_BUSY[n]
    dr24_sequence(s, n, w, "dr24_hand_early", early)
    dr24_sequence(s, n, w, "dr24_hand_built", built)


def held_flush_cases(s, n, w):
    """Stop and flush, flush alone, and reset while the build engine holds
    the waiting window and the lanes refine the older one, ARG cycles into
    refinement. Each is followed by a job of two windows."""
    early, _ = DR24_BUSY[n]
    for event, arg in (("stop_held", 5), ("flush_held", 150), ("reset_held", 300)):
        dr24_sequence(s, n, w, event, early, event=event, arg=arg)
        s.job(128)
        s.regs(budget=0xFFFF)
        s.compute(0)
        rows = s.fresh(n * 16)
        s.window("after_%s_0" % event, random_stream(random.Random(event), rows, w // 2, w // 4,
                                                     1.5, 2.0))
        s.window("after_%s_1" % event, random_stream(random.Random(event + "1"), rows, w // 2,
                                                     w // 4, 1.5, 2.0), fill=1)
DR25_KEYS = 350
DR25_SHARED = 200


def dr25_case(s, n, w):
    """Design review DR-25 at k = 128: two windows of 350 distinct keys, 200
    of them shared and none resident, then a window taken while both are
    queued. The row cache fetches a shared row once, for the older window,
    so the first window misses 350 rows of 8 lines and the second 150. At
    most 32 rows are in flight, and the rest of the first window's rows
    show as still to fetch. The clusters issue nothing while lines are
    missing, so both windows stay on the compute side, and the third
    window's deadline follows the lines that the row cache still owes the
    first, fetched or not. They lie beyond the compute bound of the queued
    products and beyond the 256 lines that the MSHRs can hold."""
    rng = random.Random(0xD25)
    job = s.job(128, c_rows_cap=64)
    s.regs(budget=0xFFFF)
    s.compute(1)
    row_lines = -(-(job.k * 4) // 64)
    own = DR25_KEYS - DR25_SHARED
    keys_a = list(range(DR25_KEYS))
    keys_b = list(range(own, own + DR25_KEYS))

    def stream(keys, rows):
        edges = list(keys)
        rng.shuffle(edges)
        return [(rows[i % len(rows)], key) for i, key in enumerate(edges)]

    fetched = set()
    for index, keys in enumerate((keys_a, keys_b)):
        missing = [key for key in keys if key not in fetched]
        fetched.update(keys)
        s.port(len(missing) * row_lines, row_lines)
        s.window("dr25_shared_%d" % index, stream(keys, s.fresh(n * 4)), fill=1)
    s.window("dr25_port", stream(keys_a, s.fresh(n * 4)), fill=1)


def regs_dict(regs, budget, yield_en):
    return dict(alpha=regs.alpha, lambda_cut=regs.lambda_cut, lambda_bal=regs.lambda_bal,
                budget=budget, cap=regs.cap, yield_en=yield_en, move_cost=regs.move_cost)


def register_effects(s, rng, n, w):
    """Each PART register written to a non-default value on a window whose
    reference placement it changes, after the same previous window. Both
    windows are marked last. The previous window meets an empty compute
    side, so it stops on its deadline after one seed level and one round.
    The held compute side keeps it queued, so no cluster waits in the
    second window, which only no gain and PART_BUDGET stop. A window is
    drawn again until the change shows in the reference."""
    effects = [
        ("alpha", pm.Regs(alpha=0x0010), 512, 0),
        ("lambda_cut", pm.Regs(lambda_cut=0x0800), 512, 0),
        ("lambda_b", pm.Regs(lambda_bal=0x0100), 512, 0),
        ("budget", pm.Regs(), 1, 0),
        ("cap", pm.Regs(cap=0x0100), 512, 0),
        ("move_cost", pm.Regs(move_cost=0), 512, 0),
        ("yield", pm.Regs(), 512, 1),
    ]
    job = job_of(512)
    job = Job(job.k, job.prod_log2, job.c_lines, 64, 32)
    base = regs_dict(pm.Regs(), 512, 0)
    for name, regs, budget, yield_en in effects:
        changed = regs_dict(regs, budget, yield_en)
        for draw in range(64):
            trial = Script(n, w)
            trial.job(512, c_rows_cap=64)
            first = trial.fresh(n * 16)
            second = first[: n * 8] + trial.fresh(n * 8)
            first_stream = random_stream(rng, first, w // 2, w // 4, 1.3, 2.0)
            second_stream = random_stream(rng, second, w // 2, w // 4, 1.3, 2.0)
            prev_window = trial.window("prev", first_stream, last=True)
            window = trial.window("win", second_stream, last=True)
            ctx = window_context(prev_window, job, base, {}, [], [0] * n)
            prev_place = part_ref.place(prev_window.graph(), ctx, n, w, budget=True,
                                        max_levels=1, max_passes=2)["placement"]
            rows = list(np.bincount(np.asarray(prev_place), minlength=n))
            ctx = window_context(window, job, base, {}, prev_place, rows)
            plain = part_ref.place(window.graph(), ctx, n, w, budget=True)
            ctx["regs"] = changed
            if name == "yield":
                moved = part_ref.place(window.graph(), ctx, n, w, budget=True, max_passes=2)
            else:
                moved = part_ref.place(window.graph(), ctx, n, w, budget=True)
            if plain["placement"] != moved["placement"]:
                break
        else:
            raise RuntimeError("no window shows the effect of %s" % name)
        s.next_okey = max(s.next_okey, trial.next_okey)
        for variant, values in (("base", base), ("set", changed)):
            s.job(512, c_rows_cap=64)
            s.compute(2)
            s.regs(budget=512)
            s.window("reg_%s_%s_prev" % (name, variant), first_stream, last=True)
            s.lines.append("regs %d %d %d %d %d %d %d" % (
                values["alpha"], values["lambda_cut"], values["lambda_bal"],
                values["budget"], values["cap"], values["yield_en"], values["move_cost"]))
            s.window("reg_%s_%s" % (name, variant), second_stream, last=True,
                     event="yield" if name == "yield" else "none", arg=3)


def directed_script(path, n, w):
    rng = random.Random(0x9A27)
    s = Script(n, w)
    light = n * 32

    # single row of W nonzeros, then all on one key, then carried
    s.job(512, c_rows_cap=64)
    s.regs(budget=0xFFFF)
    s.compute(0)
    okey = s.fresh(1)[0]
    s.window("single_row_keys", [(okey, i) for i in range(w)])
    s.window("single_row_one_key", [(okey, 0) for _ in range(w)])
    s.window("single_row_carried", [(okey, rng.randrange(4)) for _ in range(17)])

    # every nonzero on one key
    s.job(128)
    rows = s.fresh(light)
    s.window("one_key", [(rows[i % light], 0) for i in range(w)])

    # hub keys above W / N
    s.job(128)
    hubs = 3 if n >= 4 else 1
    for index in range(3):
        rows = s.fresh(n * 24)
        stream = []
        for i in range(w):
            key = (i % hubs) if i % 4 != 3 else hubs + zipf_pick(rng, w // 4, 1.5)
            stream.append((rows[zipf_pick(rng, len(rows), 1.3)], key))
        s.window("hub_keys_%d" % index, stream, fill=1)

    # W one-nonzero rows at k = 16
    s.job(16)
    s.window("one_nz_rows", [(okey, rng.randrange(w // 4)) for okey in s.fresh(w)])

    hot_rows(s, rng, n, w)

    # DR-21: full windows build a compute backlog, so that the deadline lies
    # far ahead, then a long window, a short one that closes while it runs,
    # and the last window of the job
    s.job(128)
    s.regs(budget=0xFFFF)
    s.compute(1)
    for index in range(3):
        rows = s.fresh(n * 32)
        s.window("backlog_%d" % index, random_stream(rng, rows, w, w // 4, 1.5, 2.0), fill=1)
    for index, size in enumerate((w // 2, (w * 3) // 16, w // 2, (w * 3) // 16)):
        rows = s.fresh(min(size // 3, n * 32))
        s.window("long_short_%d" % index, random_stream(rng, rows, size, w // 8, 1.5, 2.0),
                 fill=1)
    rows = s.fresh(n * 16)
    s.window("last_of_job", random_stream(rng, rows, w // 2, w // 8, 1.5, 2.0), last=True)

    # DR-23: one heavy row per window at k = 128 on a slow compute side. The
    # deadline follows the first cluster to run out of work, not the
    # cluster of the heavy row.
    dr_rng = random.Random(0xD23D24)
    s.job(128)
    s.regs(budget=0xFFFF)
    s.compute(1)
    heavy_degree = (600 * w) // 2048
    for index in range(3):
        heavy = s.fresh(1)[0]
        rest = w - heavy_degree
        light_rows = s.fresh(rest // 6)
        stream = [(heavy, dr_rng.randrange(w // 4)) for _ in range(heavy_degree)]
        stream += [(light_rows[i % len(light_rows)], dr_rng.randrange(w // 4))
                   for i in range(rest)]
        dr_rng.shuffle(stream)
        s.window("dr23_heavy_%d" % index, stream, fill=1)

    # DR-24: a long window followed by a short one that closes while the
    # long one refines, at k = 256. The long window's deadline lies far
    # ahead and the short one has time after it, so the long one keeps the
    # lanes.
    s.job(256)
    s.regs(budget=0xFFFF)
    s.compute(1)
    for index in range(2):
        s.window("dr24_queue_%d" % index,
                 random_stream(dr_rng, s.fresh(n * 16), w, w // 4, 1.5, 2.0), fill=1)
    for index in range(2):
        s.window("dr24_long_%d" % index,
                 random_stream(dr_rng, s.fresh(n * 16), w, w // 8, 1.5, 2.0), fill=1)
        s.window("dr24_short_%d" % index,
                 random_stream(dr_rng, s.fresh(n * 4), (w * 3) // 16, w // 16, 1.5, 2.0), fill=1)

    # DR-24, the last window of a job. Behind a small window that the held
    # compute side keeps queued, no cluster waits, and the last window
    # refines past its deadline until no move gains. On a fast compute side
    # every cluster waits, and it stops on its deadline after one round.
    s.job(128)
    s.regs(budget=0xFFFF)
    s.compute(2)
    s.window("dr24_last_queue", random_stream(dr_rng, s.fresh(n * 4), n * 8, n * 4, 1.0, 1.5))
    s.window("dr24_last_held", random_stream(dr_rng, s.fresh(n * 24), w // 2, w // 8, 1.5, 2.0),
             last=True)
    s.job(128)
    s.compute(0)
    s.window("dr24_last_waits", random_stream(dr_rng, s.fresh(n * 24), w // 2, w // 8, 1.5, 2.0),
             last=True)

    # YIELD in mid-pass, and without YIELD. The windows are last windows, so
    # that the deadline, whose code is lower, does not hold at the same pass
    # boundary.
    # Each follows a window of its own job that the held compute side keeps
    # queued, so that no cluster waits and the deadline of a last window
    # does not hold either.
    queue_rng = random.Random(0x51E1D)
    for index, after in enumerate((1, 7, 20, 45, 10)):
        name = "yield_off" if index == 4 else "yield_%d" % index
        s.job(512, c_rows_cap=64)
        s.compute(2)
        s.regs(budget=0xFFFF)
        s.window("before_%s" % name, random_stream(queue_rng, s.fresh(n * 8), w // 4, w // 8,
                                                   1.5, 2.0))
        s.regs(yield_en=int(index < 4), budget=0xFFFF)
        rows = s.fresh(n * 24)
        s.window(name, random_stream(rng, rows, w // 2, w // 4, 1.5, 2.0), last=True,
                 event="yield", arg=after)

    # budget 0
    s.job(512, c_rows_cap=64)
    s.compute(0)
    s.regs(budget=0)
    for index in range(3):
        rows = s.fresh(n * 16)
        s.window("budget0_%d" % index, random_stream(rng, rows, w // 2, w // 8, 1.5, 2.0))

    # every row carried, then carried rows that move
    s.job(512, c_rows_cap=64)
    s.regs(budget=0xFFFF)
    rows = s.fresh(n * 16)
    s.window("carried_base", random_stream(rng, rows, w // 2, w // 4, 1.5, 2.0))
    for index in range(3):
        s.window("all_carried_%d" % index, random_stream(rng, rows, w // 2, w // 4, 1.5, 2.0))
    s.job(512, c_rows_cap=64)
    s.regs(pm.Regs(move_cost=0), budget=0xFFFF)
    rows = s.fresh(n * 16)
    s.window("move_base", random_stream(rng, rows, w // 2, w // 4, 1.0, 2.0))
    for index in range(3):
        s.window("move_cost0_%d" % index,
                 random_stream(rng, rows, w // 2, w // 8, 1.5, 2.0, key_base=1000 * index))
    s.regs(pm.Regs(move_cost=0xFFFF), budget=0xFFFF)
    for index in range(2):
        s.window("move_costmax_%d" % index,
                 random_stream(rng, rows, w // 2, w // 8, 1.5, 2.0, key_base=5000 * index))

    # resident rows from older windows
    s.job(512, c_rows_cap=64)
    older = {}
    for index in range(4):
        rows = s.fresh(n * 12) + rng.sample(sorted(older), min(len(older), n * 4))
        s.directory({okey: older[okey] for okey in rng.sample(sorted(older), len(older) // 2)}
                    if older else {})
        s.window("resident_%d" % index, random_stream(rng, rows, w // 2, w // 4, 1.3, 2.0))
        for okey in rows:
            older[okey] = rng.randrange(n)
    s.directory({})

    # rows at room: c_rows_cap of 1 to 3, N x cap rows, then half the level
    for cap in (1, 2, 3):
        s.job(512, c_rows_cap=cap, c_level=8)
        s.regs(budget=0xFFFF)
        base = s.fresh(n * cap)
        for index in range(3):
            rows = base if index % 2 == 0 else base[:n * cap - 1] + s.fresh(1)
            s.window("room_cap%d_%d" % (cap, index),
                     random_stream(rng, rows, len(rows) * 3, len(rows), 1.0, 1.5))
    s.job(512, c_rows_cap=4)
    for index in range(3):
        rows = s.fresh(n * 2)
        s.window("room_level_%d" % index, random_stream(rng, rows, n * 6, n * 4, 1.0, 1.5))

    # light rows with a few heavy ones, reset registers, k = 128
    s.job(128)
    s.regs()
    for index in range(3):
        stream = []
        okeys = s.fresh(light)
        for r, okey in enumerate(okeys):
            degree = w // 16 if r < 4 else 1 + r % 2
            stream += [(okey, zipf_pick(rng, w // 4, 2.0)) for _ in range(degree)]
        s.window("heavy_light_%d" % index, stream[:w], fill=1)

    # stop and reset swept over the phases of one window
    for event in ("stop", "reset"):
        s.job(128)
        rows = s.fresh(n * 16)
        s.window("%s_sweep" % event, random_stream(rng, rows, w, w // 4, 1.5, 2.0),
                 event=event, arg=-1)
        s.job(128)
        rows = s.fresh(n * 16)
        s.window("after_%s_0" % event, random_stream(rng, rows, w // 2, w // 4, 1.5, 2.0))
        s.window("after_%s_1" % event, random_stream(rng, rows, w // 2, w // 4, 1.5, 2.0))

    # random windows of every size
    for job_index in range(4):
        cap = (64, 512, 16, 32)[job_index]
        s.job(512, c_rows_cap=cap)
        s.regs(budget=0xFFFF)
        s.compute(job_index % 2)
        pool = []
        for index in range(6):
            nnz = rng.randrange(16, w + 1)
            count = rng.randrange(1, max(2, min(n * cap // 2, w // 2, nnz)) + 1)
            rows = s.fresh(count // 2) + rng.sample(pool, min(len(pool), count - count // 2))
            if not rows:
                rows = s.fresh(1)
            stream = random_stream(rng, rows, nnz, rng.randrange(4, w // 2 + 1),
                                   (2.0, 1.0)[index % 2], 2.5)
            s.window("random_%d_%d" % (job_index, index), stream, fill=index % 2)
            pool = rows

    register_effects(s, rng, n, w)
    dr26_case(s, n, w)
    dr24_handover(s, n, w)
    held_flush_cases(s, n, w)
    dr25_case(s, n, w)
    s.write(path)


# -----------------------------------------------------------------------------
# Deadline reference (dsk_part notes, section 9)
# -----------------------------------------------------------------------------
def words(count, n):
    return -(-count // n)


def compute_queues(loads_before, issued, n):
    """Products still queued per cluster for each window on the compute
    side, oldest first. Each cluster issues its windows in order, and a
    window leaves once every cluster has issued all of its products."""
    left = list(issued)
    queued = []
    for loads in loads_before:
        remaining = []
        for c in range(n):
            taken = min(left[c], loads[c])
            remaining.append(loads[c] - taken)
            left[c] -= taken
        queued.append(remaining)
    return [q for q in queued if any(q)]


def deadline_ref(job, window, loads_before, issued, n, owed=0):
    """TD of a window from the products queued when it is taken, and from
    the B lines that the row cache still owes the oldest of two windows on
    the compute side, fetched or still to fetch (one beat per cycle)."""
    queued = compute_queues(loads_before, issued, n)
    if len(queued) > 2:
        raise ValueError("%d windows on the compute side" % len(queued))
    total = [sum(q[c] for q in queued) for c in range(n)]
    first_out = min((total[c] * job.c_lines) >> job.prod_log2 for c in range(n))
    last_old = 0
    if len(queued) == 2:
        last_old = max(max((queued[0][c] * job.c_lines) >> job.prod_log2 for c in range(n)),
                       owed)
    need = max(first_out, last_old)
    reserve = 2 * words(window.rows, n) + words(max(window.nnz, window.rows), n) + 16
    return max(need - reserve, 0)


def busiest_deadline(job, window, loads_before, issued, n):
    """The deadline of the busiest cluster's backlog, for comparison."""
    queued = compute_queues(loads_before, issued, n)
    total = [sum(q[c] for q in queued) for c in range(n)]
    need = max((total[c] * job.c_lines) >> job.prod_log2 for c in range(n))
    reserve = 2 * words(window.rows, n) + words(max(window.nnz, window.rows), n) + 16
    return max(need - reserve, 0)


# -----------------------------------------------------------------------------
# Check
# -----------------------------------------------------------------------------
class Checker:
    def __init__(self):
        self.errors = 0
        self.checks = 0

    def check(self, ok, what):
        self.checks += 1
        if not ok:
            self.errors += 1
            if self.errors <= 40:
                print("ERROR: %s" % what)
        return ok


def window_context(window, job, regs, directory, previous, previous_rows):
    """Carried rows take the cluster of their previous-window row, other rows
    the directory's cluster. previous is the played previous placement."""
    affinity = []
    for row in range(window.rows):
        if window.carry[row]:
            affinity.append(previous[window.prev_row[row]])
        else:
            affinity.append(directory.get(window.okeys[row], NONE))
    return {"carried": [bool(c) for c in window.carry], "affinity": affinity,
            "previous_rows": list(previous_rows), "c_rows_cap": job.c_rows_cap,
            "c_rows_level": job.c_rows_level, "regs": regs, "job": job,
            "last": window.last}


def regs_of(values):
    return pm.Regs(alpha=values["alpha"], lambda_cut=values["lambda_cut"],
                   lambda_bal=values["lambda_bal"], cap=values["cap"],
                   move_cost=values["move_cost"])


def model_figures(window, ctx, n, window_nnz, seed="heaviest"):
    """The model's sequential refinement without a budget. Its seed rows are
    the heaviest rows as the architecture's partitioner now takes them;
    seed "position" gives the model's earlier seed rows."""
    result = pm.place_window(None, None, carried=ctx["carried"], affinity=ctx["affinity"],
                             previous_rows=ctx["previous_rows"], n_clusters=n,
                             window_nnz=window_nnz, c_rows_cap=ctx["c_rows_cap"],
                             regs=regs_of(ctx["regs"]), graph=window.graph(), seed=seed)
    return result


def phase_text(stats):
    names = [name for name in part_ref.PHASE_STATS if name in stats]
    return " ".join("%d" % stats[name] for name in names)



# -----------------------------------------------------------------------------
# Hand-over reference (dsk_part notes, section 9.2)
# -----------------------------------------------------------------------------
# A pass end reported by the testbench: refinement passes done, cycles since
# the lanes took the window, then for the waiting window its presence one
# and seven cycles before the phase change, nonzeros, rows, and build stage
# at both ages (0 not built, 1 built, 2 built and scattered), then the
# products issued per cluster at both ages.
BOUND_HEAD = 8


def handover_need(n, nnz, rows, this_rows, stage, counted=False):
    """Cycles that the waiting window needs before it is due: this window's
    output sweeps, the waiting window's build and scatter while the engine
    has not finished them (always, with counted), its row load, seed rows,
    one seed level and one round, leftover, output and schedule."""
    wide = words(max(nnz, rows), n)
    need = 7 * words(rows, n) + 5 * wide + 2 * words(this_rows, n) + 5 * n + 64
    if counted or stage < 1:
        need += wide
    if counted or stage < 2:
        need += wide
    return need


def handover_due(job, loads_before, issued, loads, n):
    """A: the first cluster runs out of its queue and of this window's
    loads, and not before every cluster has issued the windows ahead."""
    queued = compute_queues(loads_before, issued, n)
    total = [sum(q[c] for q in queued) for c in range(n)]
    first_out = min(((total[c] + loads[c]) * job.c_lines) >> job.prod_log2 for c in range(n))
    ahead = max((total[c] * job.c_lines) >> job.prod_log2 for c in range(n))
    return max(first_out, ahead)


def handover_at(job, loads_before, bound, loads_pre, loads_post, this_rows, n, counted=False):
    """Whether the hand-over test holds at one pass end, over both ages of
    every input and the loads before and after the pass: True, False, or
    None where they disagree. Also the range of A and of the need."""
    _passes, _elapsed, wait_old, wait_new, nnz, rows, stage_old, stage_new = bound[:BOUND_HEAD]
    issued = (bound[BOUND_HEAD:BOUND_HEAD + n], bound[BOUND_HEAD + n:BOUND_HEAD + 2 * n])
    outcomes = set()
    dues = []
    needs = []
    for waiting in {wait_old, wait_new}:
        for stage in {stage_old, stage_new}:
            need = handover_need(n, nnz, rows, this_rows, stage, counted)
            needs.append(need)
            for counts in issued:
                for loads in (loads_pre, loads_post):
                    due = handover_due(job, loads_before, counts, loads, n)
                    dues.append(due)
                    outcomes.add(bool(waiting) and due < need)
    decided = outcomes.pop() if len(outcomes) == 1 else None
    return decided, (min(dues), max(dues)), (min(needs), max(needs))


def window_loads(window, place, n):
    loads = [0] * n
    for row in window.row_of:
        loads[place[row] % n] += 1
    return loads


def handover_check(checker, window, job, ref_ctx, loads_before, result, n, window_nnz):
    """Every pass end at which refinement went on has no hand-over, and a
    hand-over stop is one. Returns the decisions per pass end."""
    stats = result["stats"]
    bounds = result.get("bounds", [])
    passes = stats.get("refine_passes", 0)
    stop = stats.get("stop")
    checker.check([b[0] for b in bounds] == list(range(2, passes + 1)),
                  "%s: pass ends reported %s for %d passes" % (
                      window.name, [b[0] for b in bounds], passes))
    if not any(b[2] or b[3] for b in bounds):
        checker.check(stop != part_ref.STOP_HANDOVER,
                      "%s: hand-over stop with no waiting window" % window.name)
        return []
    snapshots = []
    try:
        part_ref.place(window.graph(), ref_ctx, n, window_nnz, stats, snapshots=snapshots)
    except (part_ref.StopMismatch, part_ref.ObjectiveFell) as error:
        checker.check(False, "%s: no loads per pass for the hand-over check: %s" % (
            window.name, error))
        return []
    decisions = []
    for bound in bounds:
        k = bound[0]
        pre = window_loads(window, snapshots[k - 1], n)
        post = window_loads(window, snapshots[k], n)
        rule = handover_at(job, loads_before, bound, pre, post, window.rows, n)
        counted = handover_at(job, loads_before, bound, pre, post, window.rows, n, counted=True)
        decisions.append((bound, rule, counted))
        holds = rule[0]
        if k < passes:
            checker.check(holds is not True or window.last,
                          "%s: hand-over holds after pass %d (A %d to %d, need %d to %d), "
                          "refinement went on" % ((window.name, k) + rule[1] + rule[2]))
        elif stop == part_ref.STOP_HANDOVER:
            checker.check(holds is not False,
                          "%s: hand-over stop after pass %d, where A %d to %d is not below the "
                          "need %d to %d" % ((window.name, k) + rule[1] + rule[2]))
        elif stop == part_ref.STOP_YIELD:
            checker.check(holds is not True,
                          "%s: YIELD stop after pass %d, where the hand-over holds" % (
                              window.name, k))
    for bound, rule, counted in decisions:
        print("  %s: pass %d, %d cycles after the take, waiting %d %d, stage %d %d, A %d to %d, "
              "need %d to %d (with build and scatter %d to %d), hand-over %s (%s)" % (
                  (window.name, bound[0], bound[1], bound[2], bound[3], bound[6], bound[7])
                  + rule[1] + rule[2] + counted[2] + (rule[0], counted[0])))
    return decisions


def check(script_path, results_path, n, window_nnz, uc3):
    items = read_script(script_path)
    results = read_results(results_path)
    checker = Checker()
    windows = [item for kind, item in items if kind == "window"]
    checker.check(len(results) == len(windows),
                  "%d results for %d windows" % (len(results), len(windows)))
    job = None
    regs = None
    directory = {}
    previous = []
    previous_rows = [0] * n
    placed = {}
    report = []
    position = 0
    job_loads = []
    for kind, item in items:
        if kind == "job":
            job = item
            previous = []
            previous_rows = [0] * n
            job_loads = []
            continue
        if kind == "regs":
            regs = item
            continue
        if kind == "dir":
            directory = item
            continue
        if kind != "window":
            continue
        window = item
        if position >= len(results):
            break
        result = results[position]
        position += 1
        if not checker.check(result["name"] == window.name,
                             "result %s in place of %s" % (result["name"], window.name)):
            break
        if result["aborted"]:
            previous = []
            previous_rows = [0] * n
            job_loads = []
            continue
        place = result["place"]
        if not checker.check(len(place) == window.rows,
                             "%s: %d placements for %d rows" % (window.name, len(place),
                                                               window.rows)):
            continue
        ctx = window_context(window, job, regs, directory, previous, previous_rows)
        graph = window.graph()
        stats = result["stats"]

        # deadline from the products queued when the window was taken
        issued = [stats.get("issued_%d" % c) for c in range(n)]
        owed = stats.get("owed")
        ahead = stats.get("ahead")
        expect_td = None
        busiest_td = None
        compute_td = None
        fetched_td = None
        if checker.check(None not in issued and owed is not None and ahead is not None,
                         "%s: no issue counts or owed lines at the take" % window.name):
            try:
                expect_td = deadline_ref(job, window, job_loads, issued, n, owed + ahead)
                fetched_td = deadline_ref(job, window, job_loads, issued, n, owed)
                compute_td = deadline_ref(job, window, job_loads, issued, n)
                busiest_td = busiest_deadline(job, window, job_loads, issued, n)
            except ValueError as error:
                checker.check(False, "%s: %s" % (window.name, error))
        if expect_td is not None:
            checker.check(stats.get("deadline") == expect_td,
                          "%s: deadline %s, reference %d" % (window.name, stats.get("deadline"),
                                                             expect_td))

        # The last window of a job stops on its deadline only while a
        # cluster waits; the pass reference then treats it as any window.
        ref_ctx = ctx
        if window.last and stats.get("stop") == part_ref.STOP_DEADLINE:
            checker.check(stats.get("waited") == 1, "%s: last window stopped on its deadline "
                          "while no cluster waited" % window.name)
            ref_ctx = dict(ctx, last=False)

        # reference of the hardware's passes, given the reported stop points
        try:
            reference = part_ref.place(graph, ref_ctx, n, window_nnz, result["stats"])
        except (part_ref.StopMismatch, part_ref.ObjectiveFell) as error:
            checker.check(False, "%s: %s" % (window.name, error))
            reference = None
        if reference is not None:
            ref_place = reference["placement"]
            wrong = [r for r in range(window.rows) if ref_place[r] != place[r]]
            if not checker.check(not wrong, "%s: %d rows differ from the reference, first "
                                 "row %d expected cluster %d, actual %d" % (
                                     window.name, len(wrong), wrong[0] if wrong else 0,
                                     ref_place[wrong[0]] if wrong else 0,
                                     place[wrong[0]] if wrong else 0)):
                pass
            for name, value in reference["stats"].items():
                if name in result["stats"]:
                    checker.check(result["stats"][name] == value,
                                  "%s: %s reads %d, reference %d" % (
                                      window.name, name, result["stats"][name], value))

        decisions = handover_check(checker, window, job, ref_ctx, job_loads, result, n,
                                   window_nnz)

        # every step respects the row room
        used = [0] * n
        for row, cluster in enumerate(place):
            checker.check(0 <= cluster < n, "%s: row %d on cluster %d" % (window.name, row,
                                                                        cluster))
            if not (ctx["carried"][row] and ctx["affinity"][row] == cluster):
                used[cluster % n] += 1
        for cluster in range(n):
            room = job.c_rows_cap - previous_rows[cluster]
            checker.check(used[cluster] <= room or job.c_rows_level * 2 > job.c_rows_cap,
                          "%s: cluster %d uses %d rows of room %d" % (
                              window.name, cluster, used[cluster], room))

        # objective and balance against the model's unbudgeted refinement
        model = model_figures(window, ctx, n, window_nnz)
        regs_now = regs_of(regs)
        f_hw = pm.score(graph, place, n, regs_now)
        f_model = model["score"]
        f_position = model_figures(window, ctx, n, window_nnz, "position")["score"]
        ratio, applies = pm.balance(graph, place, n)
        row = {"name": window.name, "nnz": window.nnz, "rows": window.rows,
               "keys": window.keys, "f_hw": f_hw, "f_model": f_model,
               "f_position": f_position,
               "objective_ok": pm.meets_objective(f_hw, f_model), "busiest": ratio,
               "single": not applies, "balance_ok": (not applies) or ratio <= BALANCE_LIMIT,
               "stats": result["stats"], "model_balance": model["balance"],
               "moved": sum(1 for row in range(window.rows) if ctx["carried"][row]
                            and ctx["affinity"][row] != place[row]),
               "model_place": model["placement"], "place": list(place),
               "ref_place": reference["placement"] if reference is not None else None,
               "expect_td": expect_td, "busiest_td": busiest_td, "compute_td": compute_td,
               "fetched_td": fetched_td,
               "last": window.last, "handover": decisions}
        report.append(row)
        placed[window.name] = list(place)

        previous = list(place)
        previous_rows = list(np.bincount(np.asarray(place, dtype=np.int64) % n, minlength=n))
        loads = [0] * n
        for row in window.row_of:
            loads[place[row] % n] += 1
        job_loads.append(loads)

    print_report(report, uc3)
    held_checks(checker, items, results)
    effect_checks(checker, placed)
    directed_checks(checker, report)
    exact = sum(1 for r in report if r["ref_place"] is not None
                and list(r["ref_place"]) == r["place"])
    agree = sum(1 for r in report if list(r["model_place"]) == r["place"])
    print("windows equal to the pass reference: %d of %d" % (exact, len(report)))
    print("windows equal to the model's sequential refinement: %d of %d" % (agree, len(report)))
    failures = 0
    if uc3:
        failures = judge_uc3(report)
    print("part_windows check: %d checks, %d errors" % (checker.checks, checker.errors))
    return 1 if checker.errors or failures else 0


def held_checks(checker, items, results):
    """A stop, flush or reset with a window held behind a refining one
    leaves no result for either window, and the next job is placed."""
    names = [item.name for kind, item in items if kind == "window"]
    by_name = {r["name"]: r for r in results}
    for event in HELD_EVENTS:
        if "%s_waiting" % event not in names:
            continue
        for part in ("older", "waiting"):
            name = "%s_%s" % (event, part)
            r = by_name.get(name)
            checker.check(r is not None and r["aborted"],
                          "%s: %s after the %s" % (name, "gave a result" if r else "not played",
                                                   event))
        for index in range(2):
            name = "after_%s_%d" % (event, index)
            r = by_name.get(name)
            checker.check(r is not None and not r["aborted"] and r["place"],
                          "%s: no placement after the %s" % (name, event))


def edges_per_cycle(stats):
    """Run entries read over the cycles of the passes over edges."""
    passes = 2 * stats.get("seed_levels", 0) + stats.get("refine_passes", 0)
    cycles = stats.get("pass_cycles", 0) * passes
    return stats.get("edges", 0) / cycles if cycles else 0.0


def print_report(report, uc3):
    print("F_model: the model's unbudgeted refinement from the heaviest seed rows "
          "(F_pos from its positional seed rows), gap = (F_hw - F_model) / |F_model|, "
          "1r: a single row above the mean load")
    print("%-18s %5s %4s %4s %9s %9s %9s %6s %7s %7s %3s %5s %4s %4s %2s  %s" % (
        "window", "nnz", "rows", "keys", "F_hw", "F_model", "F_pos", "ratio", "gap",
        "busiest", "1r", "e/cyc", "lvl", "rnd", "st",
        "cycles: build scatter seed left refine out, taken to offer, deadline"))
    for r in report:
        stats = r["stats"]
        ratio = r["f_hw"] / r["f_model"] if r["f_model"] else float("nan")
        print("%-18s %5d %4d %4d %9.1f %9.1f %9.1f %6.3f %7.3f %7.3f %3s %5.2f %4d %4d %2d  "
              "%s %d %d %s%s" % (
                  r["name"], r["nnz"], r["rows"], r["keys"], r["f_hw"], r["f_model"],
                  r["f_position"], ratio, gap(r["f_hw"], r["f_model"]), r["busiest"],
                  "y" if r["single"] else "n", edges_per_cycle(stats),
                  stats.get("seed_levels", -1), (stats.get("refine_passes", -1) + 1) // 2,
                  stats.get("stop", -1), phase_text(stats), stats.get("taken_to_offer", -1),
                  stats.get("deadline", -1), "F" if r["objective_ok"] else "f",
                  "-" if r["single"] else ("B" if r["balance_ok"] else "b")))


def judge_uc3(report):
    """Both targets per window; the sample is every group but the DR-20
    windows, which are reported beside it."""
    failures = 0
    groups = {}
    for r in report:
        group = r["name"].split("_")[0]
        entry = groups.setdefault(group, {"windows": 0, "objective": 0, "applies": 0,
                                          "balance": 0, "worst": 0.0})
        entry["windows"] += 1
        entry["objective"] += r["objective_ok"]
        if not r["single"]:
            entry["applies"] += 1
            entry["balance"] += r["balance_ok"]
            entry["worst"] = max(entry["worst"], r["busiest"])
        failures += (not r["objective_ok"]) + (not r["balance_ok"])
    total = {"windows": 0, "objective": 0, "applies": 0, "balance": 0}
    for group, entry in sorted(groups.items()):
        print("%-6s objective met in %2d of %2d windows, balance met in %2d of %2d where it "
              "applies (worst busiest over mean %.3f)" % (
                  group, entry["objective"], entry["windows"], entry["balance"],
                  entry["applies"], entry["worst"]))
        if group != "hot":
            for name in total:
                total[name] += entry[name]
    print("use-case-3 sample: objective met in %d of %d windows, balance met in %d of %d "
          "windows where it applies" % (total["objective"], total["windows"], total["balance"],
                                         total["applies"]))
    return failures


# Pairs of windows that must differ, named reg_X_base and reg_X_set
def effect_checks(checker, placed):
    for name in sorted(placed):
        if name.startswith("reg_") and name.endswith("_set"):
            base = name[:-4] + "_base"
            if checker.check(base in placed, "%s has no base window" % name):
                checker.check(placed[base] != placed[name],
                              "%s: the register changes no placement" % name[4:-4])


def directed_checks(checker, report):
    """Stop codes that the directed windows are built to reach."""
    by_name = {r["name"]: r for r in report}
    if not any(name.startswith("budget0") for name in by_name):
        return
    for r in report:
        stop = r["stats"].get("stop", -1)
        if r["name"].startswith("budget0"):
            checker.check(r["stats"].get("refine_passes", -1) == 0
                          and stop == part_ref.STOP_BUDGET,
                          "%s: refinement ran with a budget of 0" % r["name"])
        if r["name"].startswith("yield_") and r["name"] != "yield_off":
            checker.check(stop == part_ref.STOP_YIELD,
                          "%s: refinement not stopped by YIELD (stop %d)" % (r["name"], stop))
        if r["name"] == "yield_off":
            checker.check(stop != part_ref.STOP_YIELD,
                          "yield_off: YIELD stop without PART_CTRL.YIELD")
        if r["name"] == "last_of_job":
            checker.check(stop in (part_ref.STOP_CONVERGED, part_ref.STOP_BUDGET,
                                   part_ref.STOP_DEADLINE),
                          "last_of_job: stop %d, not no gain, budget or deadline" % stop)
    for r in report:
        if r["name"] == "dr26_neutral":
            checker.check(r["stats"].get("stop", -1) == part_ref.STOP_CONVERGED
                          and r["stats"].get("refine_passes", -1) == 4
                          and r["place"][:2] == [1, 0],
                          "dr26_neutral: stop %d after %d passes, rows 0 and 1 on %s, expected "
                          "no gain after 4 passes with rows 0 and 1 on [1, 0]" % (
                              r["stats"].get("stop", -1), r["stats"].get("refine_passes", -1),
                              r["place"][:2]))
    handovers = [r["name"] for r in report if r["stats"].get("stop", -1) == part_ref.STOP_HANDOVER]
    print("windows handed over to a waiting window: %s" % (" ".join(handovers) or "none"))
    moved = sum(r["moved"] for r in report if r["name"].startswith("move_cost0"))
    checker.check(moved > 0, "no carried row moves at a PART_MOVE_COST of 0")
    dr_checks(checker, by_name)
    handover_cases(checker, by_name)


def handover_cases(checker, by_name):
    """DR-24 hand-over windows. dr24_hand_early is handed over at the end of
    its first round. dr24_hand_built keeps the lanes there, where the rule
    that counts the held window's finished build and scatter would have
    handed them over, and is handed over one pass later."""
    for name, passes in (("dr24_hand_early_older", 2), ("dr24_hand_built_older", 3)):
        r = by_name.get(name)
        if not checker.check(r is not None, "%s: not played" % name):
            continue
        stats = r["stats"]
        checker.check(stats.get("stop") == part_ref.STOP_HANDOVER
                      and stats.get("refine_passes") == passes,
                      "%s: stop %s after %s passes, expected the hand-over after %d" % (
                          name, stats.get("stop"), stats.get("refine_passes"), passes))
        last = r["handover"][-1] if r["handover"] else None
        checker.check(last is not None and last[1][0] is True,
                      "%s: the hand-over reference does not hold at the stop" % name)
        if name.startswith("dr24_hand_built") and len(r["handover"]) >= 2:
            bound, rule, counted = r["handover"][0]
            checker.check(bound[6] == 2 and bound[7] == 2,
                          "%s: waiting window not scattered after pass 2 (stage %d %d)" % (
                              name, bound[6], bound[7]))
            checker.check(rule[0] is False and counted[0] is True,
                          "%s: after pass 2 the rule gives %s and the count with build and "
                          "scatter %s, expected False and True" % (name, rule[0], counted[0]))


def dr_checks(checker, by_name):
    """Deadline and hand-over cases of design review DR-23 to DR-25."""
    for name in ("dr23_heavy_1", "dr23_heavy_2"):
        r = by_name.get(name)
        if checker.check(r is not None and r["expect_td"] is not None,
                         "%s: not played or no deadline reference" % name):
            print("%s: deadline %d, from the busiest cluster %d" % (
                name, r["stats"]["deadline"], r["busiest_td"]))
            checker.check(r["stats"]["deadline"] < r["busiest_td"],
                          "%s: deadline %d is not before the busiest cluster's %d" % (
                              name, r["stats"]["deadline"], r["busiest_td"]))
    for name in ("dr24_long_0", "dr24_long_1"):
        r = by_name.get(name)
        if checker.check(r is not None, "%s: not played" % name):
            stop = r["stats"]["stop"]
            passes = r["stats"]["refine_passes"]
            checker.check(stop != part_ref.STOP_HANDOVER,
                          "%s: handed over although the short window had time" % name)
            checker.check(passes >= 2 and stop in (part_ref.STOP_DEADLINE,
                                                  part_ref.STOP_CONVERGED,
                                                  part_ref.STOP_BUDGET),
                          "%s: stopped after %d passes by code %d" % (name, passes, stop))
    r = by_name.get("dr24_last_held")
    if checker.check(r is not None, "dr24_last_held: not played"):
        stats = r["stats"]
        checker.check(stats["stop"] in (part_ref.STOP_CONVERGED, part_ref.STOP_BUDGET),
                      "dr24_last_held: stop %d while no cluster waits" % stats["stop"])
        checker.check(stats["taken_to_offer"] > stats["deadline"],
                      "dr24_last_held: offered at %d, not past its deadline %d" % (
                          stats["taken_to_offer"], stats["deadline"]))
    dr25_checks(checker, by_name)
    r = by_name.get("dr24_last_waits")
    if checker.check(r is not None, "dr24_last_waits: not played"):
        stats = r["stats"]
        checker.check(stats["refine_passes"] == 2
                      and stats["stop"] in (part_ref.STOP_DEADLINE, part_ref.STOP_CONVERGED),
                      "dr24_last_waits: %d passes, stop %d, with every cluster waiting" % (
                          stats["refine_passes"], stats["stop"]))


def dr25_checks(checker, by_name):
    """The window taken behind two windows that share missing keys gets the
    time that the read port gives it. Every window's deadline is compared
    with the reference in check(); here the lines that the row cache has
    still to fetch for the oldest window must be the bound that sets it,
    above the compute bound and above the lines of its fetches alone. The
    younger window's rows are not counted, so a shared row counts once.
    With two clusters each one queues 350 products of 8 cycles, more than
    the 2,800 lines of the oldest window, so there the compute bound sets
    the deadline and only the reference comparison applies."""
    r = by_name.get("dr25_port")
    if not checker.check(r is not None and r["expect_td"] is not None,
                         "dr25_port: not played or no deadline reference"):
        return
    stats = r["stats"]
    print("dr25_port: deadline %d, compute bound alone %d, fetched lines alone %d; "
          "at the take %d lines fetched and %d still to fetch for the oldest window" % (
              stats["deadline"], r["compute_td"], r["fetched_td"], stats["owed"],
              stats["ahead"]))
    clusters = sum(1 for name in stats if name.startswith("issued_"))
    if clusters > 2:
        checker.check(stats["ahead"] > 0 and stats["deadline"] > r["fetched_td"]
                      and stats["deadline"] > r["compute_td"],
                      "dr25_port: deadline %d not set by the %d lines still to fetch "
                      "(fetched lines alone %d, compute bound %d)" % (
                          stats["deadline"], stats["ahead"], r["fetched_td"], r["compute_td"]))


# -----------------------------------------------------------------------------
# The pass reference against the model's sequential refinement
# -----------------------------------------------------------------------------
def gap(f_hw, f_model):
    """(F_hw - F_model) / abs(F_model); the target is a gap of -0.1 or more."""
    return (f_hw - f_model) / abs(f_model) if f_model else 0.0


def compare_references(count, nnz, change=None, levels=None, passes=None):
    """Both references on the same windows, each window started from the pass
    reference's placement of the window before. The pass reference runs
    once to a round without a move (at most PASS_LIMIT passes) and once
    within the reset PART_BUDGET, without a deadline, or with levels or
    passes given, once capped at that many seed levels and refinement
    passes, and the chain of windows then follows the capped run."""
    capped = levels is not None or passes is not None
    n, w = 8, 2048
    job = job_of(K_UC3)
    regs = dict(alpha=0x100, lambda_cut=0x100, lambda_bal=4, budget=BUDGET_RESET, cap=0x126,
                yield_en=0, move_cost=0x400)
    print("%-6s %7s %6s %6s %6s %7s %7s %7s %6s" % (
        "tensor", "ref", "wins", "equal", "10%", "gap min", "median", "max", "open"))
    for tensor in sorted(UC3_WINDOWS):
        source = cases.zipf_job(np.random.default_rng(1), tensor, nnz)
        windows = tm.level_windows(source, wm.PRODUCT, tm.C_LEVEL_RESET)[:count]
        script = Script(n, w)
        script.job(K_UC3)
        previous = []
        previous_rows = [0] * n
        figures = {"open": [0, 0, [], 0], "budget": [0, 0, [], 0]}
        for index, source_window in enumerate(windows):
            stream = [(source_window.row_keys[r], k)
                      for r, k in zip(source_window.row_of, source_window.key_of)]
            window = script.window("%s_w%02d" % (tensor, index), stream)
            ctx = window_context(window, job, regs, {}, previous, previous_rows)
            graph = window.graph()
            model = model_figures(window, ctx, n, w)
            for name in ("open", "budget"):
                if name == "budget" and capped:
                    reference = part_ref.place(graph, ctx, n, w, None, max_levels=levels,
                                               max_passes=passes, change=change)
                else:
                    reference = part_ref.place(graph, ctx, n, w, None, max_passes=PASS_LIMIT,
                                               budget=name == "budget", change=change)
                f_ref = pm.score(graph, reference["placement"], n, regs_of(regs))
                entry = figures[name]
                entry[0] += list(reference["placement"]) == list(model["placement"])
                entry[1] += pm.meets_objective(f_ref, model["score"])
                entry[2].append(gap(f_ref, model["score"]))
                entry[3] += name == "open" and reference["stop"] is None
                if name == ("budget" if capped else "open"):
                    previous = list(reference["placement"])
            previous_rows = list(np.bincount(np.asarray(previous), minlength=n))
        for name in ("open", "budget"):
            same, met, gaps, open_count = figures[name]
            gaps = np.array(gaps)
            print("%-6s %7s %6d %6d %6d %7.3f %7.3f %7.3f %6d" % (
                tensor, "capped" if name == "budget" and capped else name, len(windows), same,
                met, gaps.min(), np.median(gaps),
                gaps.max(), open_count))


def reference_uc3(verbose=True, change=None, levels=None, passes=None):
    """The pass reference without a budget on the use-case-3 sample, each
    window run as the last of its job and started from the reference's
    placement of the window before. A window whose passes do not end, or in
    which the objective falls, counts as missed and is reported. levels and
    passes cap the seed levels and refinement passes, so that levels 1 and
    passes 2 give the floor of the deadline."""
    n, w = 8, 2048
    job = job_of(K_UC3)
    regs = dict(alpha=0x100, lambda_cut=0x100, lambda_bal=4, budget=BUDGET_RESET, cap=0x126,
                yield_en=0, move_cost=0x400)
    if verbose:
        print("%-10s %5s %9s %9s %9s %7s %7s %3s %4s %5s  %s" % (
            "window", "nnz", "F_pass", "F_model", "F_mseed", "gap", "busiest", "1r",
            "left", "pass", "targets"))
    totals = {"windows": 0, "objective": 0, "applies": 0, "balance": 0, "errors": 0}
    for tensor in sorted(UC3_WINDOWS):
        script = Script(n, w)
        script.job(K_UC3)
        previous = []
        previous_rows = [0] * n
        for index, source in enumerate(uc3_windows(tensor, UC3_WINDOWS[tensor])):
            stream = [(source.row_keys[r], k) for r, k in zip(source.row_of, source.key_of)]
            window = script.window("%s_w%02d" % (tensor, index), stream)
            ctx = window_context(window, job, regs, {}, previous, previous_rows)
            graph = window.graph()
            model = model_figures(window, ctx, n, w)
            try:
                reference = part_ref.place(graph, ctx, n, w, change=change, max_levels=levels,
                                           max_passes=passes)
            except (part_ref.StopMismatch, part_ref.ObjectiveFell) as error:
                print("ERROR: %s: %s" % (window.name, error))
                totals["errors"] += 1
                totals["windows"] += 1
                script.job(K_UC3)
                previous, previous_rows = [], [0] * n
                continue
            place = reference["placement"]
            f_pass = pm.score(graph, place, n, regs_of(regs))
            ratio, applies = pm.balance(graph, place, n)
            met = pm.meets_objective(f_pass, model["score"])
            balanced = (not applies) or ratio <= BALANCE_LIMIT
            totals["windows"] += 1
            totals["objective"] += met
            totals["applies"] += applies
            totals["balance"] += applies and balanced
            if verbose:
                print("%-10s %5d %9.1f %9.1f %9.1f %7.3f %7.3f %3s %4d %5d  %s%s" % (
                    window.name, window.nnz, f_pass, model["score"], model["seed_score"],
                    gap(f_pass, model["score"]), ratio, "n" if applies else "y",
                    reference["leftover_rows"], reference["passes"], "F" if met else "f",
                    "B" if applies and balanced else ("b" if applies else "-")))
            previous = list(place)
            previous_rows = list(np.bincount(np.asarray(place), minlength=n))
    print("pass reference without a budget on the use-case-3 sample: objective met in %d of "
          "%d windows, balance met in %d of %d where it applies, %d windows without an end "
          "or with a falling objective" % (totals["objective"], totals["windows"],
                                           totals["balance"], totals["applies"],
                                           totals["errors"]))
    return totals


CAUSES = (
    ("model seed", "refinement from the model's seed placement and homes", None),
    ("other seed homes", "the other seed key rule: keys without a home on any cluster, or "
     "keys on open clusters", "flip"),
    ("carried rows stay", "no seed row leaves its cluster", {"carried_stay": True}),
    ("hub keys", "seed levels expand every key", {"hub": 1 << 20}),
    ("exact loads", "row-pass gains from the loads after the batch before", {"lag": 1}),
    ("sequential", "single-row moves against the exact loads", {"sequential": True}),
    ("rows first", "each round's row pass before its key pass", {"rows_first": True}),
    ("model order", "the model's seed, sequential moves and rows first",
     {"sequential": True, "rows_first": True}),
)


def causes(base_change):
    """The unbudgeted pass reference on the use-case-3 sample with one rule
    at a time replaced by the model's. Every variant sees the carried rows
    and room of the base reference's chain of placements, so F_model is the
    same for all."""
    n, w = 8, 2048
    job = job_of(K_UC3)
    regs = dict(alpha=0x100, lambda_cut=0x100, lambda_bal=4, budget=BUDGET_RESET, cap=0x126,
                yield_en=0, move_cost=0x400)
    names = ["base"] + [name for name, _, _ in CAUSES]
    missed = {name: [] for name in names}
    count = 0
    for tensor in sorted(UC3_WINDOWS):
        script = Script(n, w)
        script.job(K_UC3)
        previous = []
        previous_rows = [0] * n
        for index, source in enumerate(uc3_windows(tensor, UC3_WINDOWS[tensor])):
            stream = [(source.row_keys[r], k) for r, k in zip(source.row_of, source.key_of)]
            window = script.window("%s_w%02d" % (tensor, index), stream)
            ctx = window_context(window, job, regs, {}, previous, previous_rows)
            graph = window.graph()
            f_model = model_figures(window, ctx, n, w)["score"]
            seed = pm.Placer(graph, n, w, ctx["c_rows_cap"], ctx["carried"], ctx["affinity"],
                             ctx["previous_rows"], regs_of(regs))
            seed.load_heaviest()
            seed.grow()
            seed.leftover()
            homes = [None if h == pm.NONE else h for h in seed.home]
            base = part_ref.place(graph, ctx, n, w, change=base_change)
            results = {"base": base}
            for name, _, change in CAUSES:
                merged = dict(base_change)
                if change == "flip":
                    merged["seed_homes_once"] = not base_change.get("seed_homes_once")
                else:
                    merged.update(change or {})
                start = (list(seed.place), homes) if change is None or name == "model order" \
                    else None
                results[name] = part_ref.place(graph, ctx, n, w, change=merged, start=start)
            for name in names:
                f_pass = pm.score(graph, results[name]["placement"], n, regs_of(regs))
                if not pm.meets_objective(f_pass, f_model):
                    missed[name].append(window.name)
            count += 1
            previous = list(base["placement"])
            previous_rows = list(np.bincount(np.asarray(previous), minlength=n))
    descriptions = {name: text for name, text, _ in CAUSES}
    descriptions["base"] = "the reference as given"
    for name in names:
        print("%-18s met %2d of %d  missed: %s" % (name, count - len(missed[name]), count,
                                                   " ".join(missed[name]) or "none"))
    for name in names:
        print("  %-18s %s" % (name, descriptions[name]))
    return missed


# -----------------------------------------------------------------------------
# Where the played windows fall short
# -----------------------------------------------------------------------------
def played(script_path, results_path, n):
    """Each played window with the context that the unit saw."""
    items = read_script(script_path)
    results = read_results(results_path)
    job = regs = None
    directory = {}
    previous = []
    previous_rows = [0] * n
    position = 0
    for kind, item in items:
        if kind == "job":
            job, previous, previous_rows = item, [], [0] * n
        elif kind == "regs":
            regs = item
        elif kind == "dir":
            directory = item
        elif kind == "window" and position < len(results):
            result = results[position]
            position += 1
            if result["aborted"]:
                previous, previous_rows = [], [0] * n
                continue
            yield item, window_context(item, job, regs, directory, previous, previous_rows), \
                result
            previous = list(result["place"])
            previous_rows = list(np.bincount(np.asarray(previous) % n, minlength=n))


def rounds(script_path, results_path, n, window_nnz, change=None, most=10):
    """Per played window: the objective of the unit's seed and of the passes
    after 1, 2 and 3 rounds from it, the rounds that reach the target, the
    rows left to the leftover pass, round-one row candidates refused by the
    batch rule, and the deadline against the cycles of the floor."""
    print("F_seed: after the seed levels run and the leftover pass, F_rN: after N rounds, "
          "need: rounds to the target, left: rows placed by the leftover pass, "
          "refused: round-one row candidates that only the lead condition refused, of all, spare: TD less the cycles to the end of "
          "round one")
    print("%-12s %8s %8s %8s %8s %8s %8s %8s %4s %4s %4s %8s %5s %5s %5s" % (
        "window", "F_hw", "F_model", "F_mseed", "F_seed", "F_r1", "F_r2", "F_r3", "lvl",
        "need", "left", "refused", "TD", "floor", "spare"))
    for window, ctx, result in played(script_path, results_path, n):
        stats = result["stats"]
        graph = window.graph()
        regs = regs_of(ctx["regs"])
        model = model_figures(window, ctx, n, window_nnz)
        f_model = model["score"]
        levels = stats.get("seed_levels", 1)
        run = dict(ctx, last=True)
        figures = []
        need = None
        for count in range(most + 1):
            trace = []
            reference = part_ref.place(graph, run, n, window_nnz, None, max_levels=levels,
                                       max_passes=2 * count, trace=trace, change=change)
            f_ref = pm.score(graph, reference["placement"], n, regs)
            if count <= 3:
                figures.append(f_ref)
            if count == 1:
                refused = "%d/%d" % (reference["stats"]["refused"],
                                     reference["stats"]["candidates"])
                left = reference["leftover_rows"]
            if need is None and pm.meets_objective(f_ref, f_model):
                need = count
            if count >= 3 and (need is not None or reference["stop"] is not None):
                break
        floor = sum(stats.get(name, 0) for name in part_ref.PHASE_STATS[:4])
        floor += 2 * stats.get("pass_cycles", 0) + 1
        print("%-12s %8.1f %8.1f %8.1f %8.1f %8.1f %8.1f %8.1f %4d %4s %4d %8s %5d %5d %5d" % (
            window.name, pm.score(graph, result["place"], n, regs), f_model,
            model["seed_score"], figures[0], figures[1], figures[2], figures[3], levels,
            "-" if need is None else need, left, refused, stats.get("deadline", -1), floor,
            stats.get("deadline", 0) - floor))
    return 0


# -----------------------------------------------------------------------------
# Hand-worked cases of the pass reference
# -----------------------------------------------------------------------------
def selftest():
    """Cases worked by hand from the specification's rules."""
    failures = []
    regs = dict(alpha=0x100, lambda_cut=0x100, lambda_bal=4, budget=512, cap=0x126,
                yield_en=0, move_cost=0x400)

    def ctx_of(rows, cap, previous_rows, carried=None, affinity=None):
        return {"carried": carried or [False] * rows, "affinity": affinity or [NONE] * rows,
                "previous_rows": previous_rows, "c_rows_cap": cap, "c_rows_level": cap,
                "regs": regs, "last": True}

    # Seed rows: the heaviest row takes the cluster with the least room left.
    graph = pm.Graph([0, 0, 0, 1, 2, 2], [0, 1, 2, 3, 4, 5], 3, 6)
    state = part_ref.Passes(graph, ctx_of(3, 4, [3, 0]), 2, 512)
    state.row_load()
    state.seed_rows()
    if state.top != [0, 2] or state.place[:3] != [0, None, 1]:
        failures.append("seed rows %s placed %s, expected [0, 2] on [0, None, 1]"
                        % (state.top, state.place))

    # A carried seed row whose 2 x LB x D x D (72) is not above
    # PART_MOVE_COST stays and marks its own cluster seeded, although
    # cluster 0 has less room left.
    graph = pm.Graph([0, 0, 0, 1, 2, 2], [0, 1, 2, 3, 4, 5], 3, 6)
    state = part_ref.Passes(graph, ctx_of(3, 4, [3, 0], [True, False, False], [1, NONE, NONE]),
                            2, 512)
    state.row_load()
    state.seed_rows()
    if state.place[:3] != [1, None, 0] or state.load != [2, 3] or state.used != [1, 0]:
        failures.append("carried seed row: placed %s, loads %s, room used %s, expected "
                        "[1, None, 0], [2, 3], [1, 0]" % (state.place, state.load, state.used))

    # With PART_MOVE_COST 0 the same row leaves for cluster 0, which has
    # less room left, and the next seed row takes cluster 1.
    regs["move_cost"] = 0
    state = part_ref.Passes(graph, ctx_of(3, 4, [3, 0], [True, False, False], [1, NONE, NONE]),
                            2, 512)
    regs["move_cost"] = 0x400
    state.row_load()
    state.seed_rows()
    if state.place[:3] != [0, None, 1] or state.load != [3, 2] or state.used != [1, 1]:
        failures.append("carried seed row at move cost 0: placed %s, loads %s, room used %s, "
                        "expected [0, None, 1], [3, 2], [1, 1]"
                        % (state.place, state.load, state.used))

    # Leftover: the k-th unplaced row of a group takes the k-th least-loaded
    # cluster below the share (3 here), the rest wait for the next cycle
    # with the loads updated. Cluster 0 starts at 5, so rows 0 to 2 go to
    # cluster 1, and row 3 finds no cluster below the share and takes the
    # least-loaded cluster with room.
    graph = pm.Graph([0, 1, 2, 3, 3, 3], [0, 1, 2, 3, 4, 5], 4, 6)
    state = part_ref.Passes(graph, ctx_of(4, 8, [0, 0]), 2, 512)
    state.load = [5, 0]
    state.leftover()
    if state.place != [1, 1, 1, 1]:
        failures.append("leftover placed %s, expected [1, 1, 1, 1]" % state.place)

    # From equal loads both clusters are below the share, so each group of
    # two rows is spread one row per cluster.
    state = part_ref.Passes(graph, ctx_of(4, 8, [0, 0]), 2, 512)
    state.leftover()
    if state.place != [0, 1, 0, 1]:
        failures.append("leftover from equal loads placed %s, expected [0, 1, 0, 1]"
                        % state.place)

    # Every nonzero on one key, 256 rows of 8 on 8 clusters: the key's home
    # is cluster 0 (all counts equal), and 4 rows move there before
    # CAPLOAD = 294 stops the batch rule.
    rows = 256
    graph = pm.Graph([r for r in range(rows) for _ in range(8)], [0] * (rows * 8), rows, 1)
    result = part_ref.place(graph, ctx_of(rows, 64, [0] * 8), 8, 2048, max_passes=2,
                            budget=True)
    loads = np.bincount(np.asarray(result["placement"])[graph.row_of], minlength=8)
    if result["stats"]["row_moves"] != 4 or loads[0] != 288:
        failures.append("one key: %d row moves, loads %s, expected 4 moves and 288 on 0"
                        % (result["stats"]["row_moves"], list(loads)))

    # Budget: passes start while the passes so far took less than PART_BUDGET.
    regs["budget"] = 1
    result = part_ref.place(graph, ctx_of(rows, 64, [0] * 8), 8, 2048, budget=True)
    if result["passes"] != 1 or result["stop"] != part_ref.STOP_BUDGET:
        failures.append("budget 1: %d passes, stop %s" % (result["passes"], result["stop"]))

    # DR-26: of the two neutral rows on the heavier cluster only the first
    # moves, and the second round moves nothing (loads 252 and 260).
    regs["budget"] = 0xFFFF
    for n, w in ((8, 2048), (2, 512)):
        script = Script(n, w)
        script.job(128)
        stream, directory = dr26_stream(script, n, w)
        window = script.window("dr26", stream, last=True)
        ctx = window_context(window, job_of(128), regs, directory, [], [0] * n)
        graph = window.graph()
        result = part_ref.place(graph, ctx, n, w)
        loads = list(np.bincount(np.asarray(result["placement"])[graph.row_of], minlength=n))
        if (result["placement"][:2] != [1, 0] or loads[:2] != [252, 260]
                or result["stop"] != part_ref.STOP_CONVERGED or result["passes"] != 4):
            failures.append("DR-26 at N = %d: rows 0 and 1 on %s, loads %s, stop %s after %d "
                            "passes" % (n, result["placement"][:2], loads[:2], result["stop"],
                                        result["passes"]))

    # Every window of the use-case-3 sample ends without a budget, and its
    # objective never falls in a refinement pass.
    totals = reference_uc3(verbose=False)
    if totals["errors"]:
        failures.append("%d sample windows without an end or with a falling objective"
                        % totals["errors"])

    for failure in failures:
        print("ERROR: reference self-test: %s" % failure)
    print("reference self-test: %d cases, %d failed" % (9, len(failures)))
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    u = sub.add_parser("uc3")
    u.add_argument("out")
    u.add_argument("--ci", action="store_true")
    d = sub.add_parser("directed")
    d.add_argument("out")
    d.add_argument("--small", action="store_true")
    sub.add_parser("selftest")
    q = sub.add_parser("uc3ref")
    q.add_argument("--change", action="append", default=[],
                   help="diagnosis rule of part_ref.place: seed_homes_once, carried_stay, "
                   "sequential, rows_first, no_slack")
    q.add_argument("--levels", type=int, help="at most this many seed levels")
    q.add_argument("--passes", type=int, help="at most this many refinement passes")
    k = sub.add_parser("causes")
    k.add_argument("--seed-homes-once", action="store_true")
    r = sub.add_parser("compare")
    r.add_argument("--windows", type=int, default=40)
    r.add_argument("--nnz", type=int, default=200000)
    r.add_argument("--change", action="append", default=[], help="as for uc3ref")
    r.add_argument("--levels", type=int, help="caps the second run's seed levels")
    r.add_argument("--passes", type=int, help="caps the second run's refinement passes")
    o = sub.add_parser("rounds")
    o.add_argument("script")
    o.add_argument("results")
    o.add_argument("--small", action="store_true")
    o.add_argument("--change", action="append", default=[], help="as for uc3ref")
    c = sub.add_parser("check")
    c.add_argument("script")
    c.add_argument("results")
    c.add_argument("--uc3", action="store_true")
    c.add_argument("--small", action="store_true")
    args = parser.parse_args()
    if args.command == "uc3":
        uc3_script(args.out, args.ci)
        return 0
    if args.command == "directed":
        n, w = (2, 512) if args.small else (8, 2048)
        directed_script(args.out, n, w)
        return 0
    if args.command == "selftest":
        return selftest()
    if args.command == "uc3ref":
        change = {}
        for name in args.change:
            key, _, value = name.partition("=")
            change[key] = value or True
        totals = reference_uc3(change=change,
                               levels=args.levels, passes=args.passes)
        return 1 if totals["errors"] else 0
    if args.command == "causes":
        causes({"seed_homes_once": True} if args.seed_homes_once else {})
        return 0
    if args.command == "compare":
        compare_references(args.windows, args.nnz, change={name: True for name in args.change},
                           levels=args.levels, passes=args.passes)
        return 0
    n, w = (2, 512) if args.small else (8, 2048)
    if args.command == "rounds":
        return rounds(args.script, args.results, n, w,
                      change={name: True for name in args.change})
    return check(args.script, args.results, n, w, args.uc3)


if __name__ == "__main__":
    sys.exit(main())
