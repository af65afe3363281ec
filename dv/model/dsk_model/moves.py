# =============================================================================
# moves.py : recurring rows whose key groups shift between windows
# =============================================================================

import dataclasses

import numpy as np

from . import formats as fm
from . import part_ref
from . import partition as pm
from . import traffic as tm
from .build import (CSR_IRQ_STATUS, CSR_PART_BUDGET, CSR_PART_CAP, CSR_PART_CTRL,
                    CSR_PART_LBAL, CSR_PART_MOVE_COST, CSR_RING_HEAD, CSR_RING_TAIL,
                    CSR_STATUS, STATUS_INIT, job_windows, max_cycles)
from .resident import check_windows
from .window import CLOSE_BCAP, CLOSE_CCAP

TRACED_ROWS = 24

# Windows closing on C-row and B-row capacity in turn
CLOSE_MIXED = "mixed"


@dataclasses.dataclass(frozen=True)
class MoveSpec:
    fmt: str
    k: int
    close: str
    windows: int
    regs: pm.Regs
    budget: int
    shift: float
    evict: bool = False
    degree: int = 6
    own: float = 0.8
    bounce: bool = False
    memory: tuple = None
    changes: tuple = ()
    yield_bit: bool = False


# -----------------------------------------------------------------------------
# Placement by the partitioner passes
# -----------------------------------------------------------------------------
# Passes that every window runs whatever the deadline: the first seed
# level and the first refinement round
FLOOR_LEVELS = 1
FLOOR_PASSES = 2


def window_context(carried, affinity, previous_rows, cfg, k, regs, budget, last):
    return {"carried": carried, "affinity": affinity, "previous_rows": list(previous_rows),
            "c_rows_cap": cfg.c_rows_cap(k), "last": last,
            "regs": {"alpha": regs.alpha, "lambda_cut": regs.lambda_cut,
                     "lambda_bal": regs.lambda_bal, "move_cost": regs.move_cost,
                     "cap": regs.cap, "budget": budget}}


def run_window(graph, ctx, cfg, levels=None, passes=None, snapshots=None):
    return part_ref.place(graph, ctx, cfg.n_clusters, cfg.window_nnz, budget=True,
                          max_levels=levels, max_passes=passes, snapshots=snapshots)


def stop_placements(graph, ctx, cfg, full):
    """Every placement at which the hardware can leave a window after the
    first of its job.

    The deadline, the hand-over and YIELD can end the seed after any level
    from the first to the last of the full seed, and refinement at any pass
    boundary from the end of the first round (or an earlier stop on
    PART_BUDGET or no gain) to the end that the window reaches by itself.
    """
    for levels in range(FLOOR_LEVELS, max(FLOOR_LEVELS, full["levels"]) + 1):
        snapshots = []
        run_window(graph, ctx, cfg, levels, snapshots=snapshots)
        yield from snapshots[min(FLOOR_PASSES, len(snapshots) - 1):]


def hardware_window(graph, ctx, cfg, first):
    """Placement of one window and whether the hardware's placement is known.

    The first window of a job sees an empty compute side, so its deadline
    is 0 and every cluster waits, and it stops after the floor, whether or
    not it is also the last. Any other window is known only when every
    placement it can stop at is the same: the last window of a job refines
    past its deadline only while no cluster waits, and the hand-over and
    the deadline follow the compute work ahead, which the model does not
    time.
    """
    full = run_window(graph, ctx, cfg)
    if first:
        return run_window(graph, ctx, cfg, FLOOR_LEVELS, FLOOR_PASSES), True
    known = all(placement == full["placement"]
                for placement in stop_placements(graph, ctx, cfg, full))
    return full, known


def settled_moves(graph, ctx, cfg, full):
    """Rows off their affinity in every placement the hardware can stop at."""
    affinity = ctx["affinity"]
    settled = set(row for row, cluster in enumerate(affinity) if cluster != pm.NONE)
    for placement in stop_placements(graph, ctx, cfg, full):
        settled = set(row for row in settled if placement[row] != affinity[row])
        if not settled:
            break
    return len(settled)


# -----------------------------------------------------------------------------
# Moves the model predicts
# -----------------------------------------------------------------------------
def predict(job, cfg, regs, budget):
    """Placement of every window with the case's registers, and its moves.

    A window is exact when the passes the hardware runs on it are known,
    every earlier window is exact and no row has been evicted before it,
    so its affinities and placement equal the hardware's.
    """
    windows = job_windows(job, cfg)
    residency = tm.RowResidency(cfg, job.k)
    previous = {}
    previous_rows = [0] * cfg.n_clusters
    seen = set()
    exact = True
    report = {"windows": [], "moves": 0, "exact_moves": 0, "exact_windows": 0,
              "evictions": 0, "upper": 0, "moved_rows": [], "settled_moves": 0}
    for number, window in enumerate(windows):
        graph = pm.Graph.of_window(window)
        carried = []
        affinity = []
        for okey in window.row_keys:
            if okey in previous:
                carried.append(True)
                affinity.append(previous[okey])
            else:
                carried.append(False)
                affinity.append(residency.cluster_of(okey))
        last = number == len(windows) - 1
        ctx = window_context(carried, affinity, previous_rows, cfg, job.k, regs, budget, last)
        result, known = hardware_window(graph, ctx, cfg, number == 0)
        placement = np.asarray(result["placement"], dtype=np.int64)
        predictable = exact and residency.evictions == 0
        exact = predictable and known
        if predictable and not exact:
            report["settled_moves"] += settled_moves(graph, ctx, cfg, result)
        moves_before = residency.moves
        evictions_before = residency.evictions
        for row, okey in enumerate(window.row_keys):
            old = residency.cluster_of(okey)
            if old != pm.NONE and old != placement[row]:
                report["moved_rows"].append(int(okey))
        residency.schedule(window, placement)
        moves = residency.moves - moves_before
        report["windows"].append({
            "nnz": window.nnz, "rows": window.rows, "keys": window.keys,
            "carried": sum(carried), "moves": moves,
            "evictions": residency.evictions - evictions_before,
            "row_moves": result["stats"]["row_moves"],
            "key_moves": result["stats"]["key_moves"],
            "levels": result["levels"], "passes": result["passes"],
            "stop": result["stop"], "exact": exact,
        })
        report["moves"] += moves
        if exact:
            report["exact_moves"] += moves
            report["exact_windows"] += 1
        # A row drains at most one partial per window that holds it
        report["upper"] += sum(1 for okey in window.row_keys if okey in seen)
        seen.update(window.row_keys)
        previous = {okey: int(placement[row]) for row, okey in enumerate(window.row_keys)}
        previous_rows = np.bincount(placement, minlength=cfg.n_clusters).tolist()
    report["evictions"] = residency.evictions
    return report


# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------
def shift_groups(rng, groups, count, share, bounce=False):
    """Move a share of the rows to another key group.

    With bounce, the first share of the rows instead flips between its
    group and the partner group (index xor 1) in every window, so those
    rows return to the cluster they left one window before.
    """
    moved = groups.copy()
    if bounce:
        flips = np.arange(int(round(share * len(groups))))
        moved[flips] = groups[flips] ^ 1
        return moved
    for position in rng.permutation(len(groups))[:int(round(share * len(groups)))]:
        moved[position] = (groups[position] + 1 + rng.integers(0, count - 1)) % count
    return moved


def row_nonzeros(rng, row, degree, own_keys, all_keys, own):
    """A row's nonzeros, each on its own group's keys with probability own."""
    picks = [int(rng.choice(own_keys)) if rng.random() < own else int(rng.choice(all_keys))
             for _ in range(degree)]
    return [row] * degree, picks


def group_order(rng, rows, picks, group_of):
    """Nonzeros grouped by their row's group, so that row ids follow the groups.

    In the first window this puts the seed position of region g on the
    first row of group g, and the seed then grows each group whole.
    """
    rows = np.asarray(rows)
    groups = np.asarray([group_of[int(row)] for row in rows])
    order = np.concatenate([rng.permutation(np.flatnonzero(groups == group))
                            for group in sorted(set(groups.tolist()))])
    return rows[order], np.asarray(picks)[order]


def ccap_stream(b, spec, level, b_cap):
    """Windows of exactly `level` rows that close on C-row capacity.

    Three quarters of the rows recur in every window. The rest alternate
    between two sets (resident rows found again by the directory), or are
    new in every window when the case evicts. Keys form one group per
    cluster and stay the same across windows. The first window holds whole
    groups of equal load, and later windows move a share of the recurring
    rows to other groups.
    """
    rng = b.rng
    clusters = b.cfg.n_clusters
    per_group = max(2, min(b_cap // clusters, 4))
    keys = np.arange(clusters * per_group)
    degree = max(2, min(spec.degree, (b.cfg.window_nnz - 1) // level))
    if spec.evict:
        recurring = level // 2
    else:
        recurring = level * 3 // 4
    others = level - recurring
    recur = np.arange(recurring)
    groups = recur % clusters
    sets = [recurring + np.arange(others), recurring + others + np.arange(others)]
    okeys = []
    ckeys = []
    for number in range(spec.windows):
        if number:
            groups = shift_groups(rng, groups, clusters, spec.shift, spec.bounce)
        if spec.evict:
            extra = recurring + number * others + np.arange(others)
        else:
            extra = sets[number % 2]
        if number:
            extra_groups = rng.integers(0, clusters, len(extra))
        else:
            extra_groups = np.arange(len(extra)) % clusters
        own_share = spec.own if number else 1.0
        group_of = dict(zip(recur.tolist(), groups.tolist()))
        group_of.update(zip(extra.tolist(), extra_groups.tolist()))
        rows = []
        picks = []
        for row, group in group_of.items():
            own = keys[group * per_group:(group + 1) * per_group]
            r, p = row_nonzeros(rng, int(row), degree, own, keys, own_share)
            rows += r
            picks += p
        if number == 0:
            rows, picks = group_order(rng, rows, picks, group_of)
        else:
            order = rng.permutation(len(rows))
            # A row the previous window does not hold comes first, so the
            # window before closes exactly here on C-row capacity
            first = int(np.flatnonzero(np.asarray(rows)[order] == extra[0])[0])
            order[[0, first]] = order[[first, 0]]
            rows = np.asarray(rows)[order]
            picks = np.asarray(picks)[order]
        okeys.append(np.asarray(rows))
        ckeys.append(np.asarray(picks))
    distinct_rows = recurring + (spec.windows if spec.evict else 2) * others
    return np.concatenate(okeys), np.concatenate(ckeys), distinct_rows, len(keys)


def bcap_stream(b, spec, level, b_cap):
    """Windows of exactly `b_cap` new keys that close on B-row capacity.

    Every window uses a fresh key pool split into one group per cluster.
    Four rows per cluster recur in every window, one more per cluster
    alternates between two sets, and a share of the recurring rows takes
    its nonzeros from another group in each window.
    """
    rng = b.rng
    clusters = b.cfg.n_clusters
    recurring = 4 * clusters
    others = clusters
    assert recurring + others <= level
    recur = np.arange(recurring)
    groups = recur % clusters
    sets = [recurring + np.arange(others), recurring + others + np.arange(others)]
    rows_per_window = recurring + others
    degree = max(2, min(spec.degree, (b.cfg.window_nnz - b_cap) // rows_per_window))
    okeys = []
    ckeys = []
    for number in range(spec.windows):
        if number:
            groups = shift_groups(rng, groups, clusters, spec.shift, spec.bounce)
            extra_groups = rng.integers(0, clusters, others)
        else:
            extra_groups = np.arange(others) % clusters
        own_share = spec.own if number else 1.0
        pool = number * b_cap + np.arange(b_cap)
        key_group = np.arange(b_cap) * clusters // b_cap
        group_of = dict(zip(recur.tolist(), groups.tolist()))
        group_of.update(zip(sets[number % 2].tolist(), extra_groups.tolist()))
        rows = []
        picks = []
        for row, group in group_of.items():
            own = pool[key_group == group]
            r, p = row_nonzeros(rng, int(row), degree, own, pool, own_share)
            rows += r
            picks += p
        # Every key of the pool appears, on a row of its group where there is one
        for key in sorted(set(pool.tolist()) - set(picks)):
            group = key_group[key - number * b_cap]
            holders = [row for row, g in group_of.items() if g == group] or list(group_of)
            rows.append(int(rng.choice(holders)))
            picks.append(key)
        if number == 0:
            rows, picks = group_order(rng, rows, picks, group_of)
        else:
            order = rng.permutation(len(rows))
            rows = np.asarray(rows)[order]
            picks = np.asarray(picks)[order]
        okeys.append(np.asarray(rows))
        ckeys.append(np.asarray(picks))
        assert len(rows) <= b.cfg.window_nnz
    distinct_rows = recurring + 2 * others
    return np.concatenate(okeys), np.concatenate(ckeys), distinct_rows, spec.windows * b_cap


def mixed_stream(b, spec, level, b_cap):
    """Windows that close on C-row and on B-row capacity in turn.

    Even windows hold exactly the C-row level in rows on a fixed set of key
    groups, three quarters of them recurring and the rest from one of two
    alternating sets. Odd windows hold the recurring rows and half of the
    next even window's set on a fresh pool of exactly the B-row capacity
    in keys.
    """
    rng = b.rng
    clusters = b.cfg.n_clusters
    per_group = max(2, min(b_cap // clusters, 4))
    fixed = np.arange(clusters * per_group)
    recurring = level * 3 // 4
    others = level - recurring
    recur = np.arange(recurring)
    groups = recur % clusters
    sets = [recurring + np.arange(others), recurring + others + np.arange(others)]
    ccap_degree = max(2, min(spec.degree, (b.cfg.window_nnz - 1) // level))
    bcap_degree = max(2, min(spec.degree, (b.cfg.window_nnz - b_cap) // (recurring + others)))
    okeys = []
    ckeys = []
    for number in range(spec.windows):
        if number:
            groups = shift_groups(rng, groups, clusters, spec.shift, spec.bounce)
        group_of = dict(zip(recur.tolist(), groups.tolist()))
        own_share = spec.own if number else 1.0
        rows = []
        picks = []
        if number % 2 == 0:
            extra = sets[number // 2 % 2]
            if number:
                extra_groups = rng.integers(0, clusters, len(extra))
            else:
                extra_groups = np.arange(len(extra)) % clusters
            group_of.update(zip(extra.tolist(), extra_groups.tolist()))
            for row, group in group_of.items():
                own = fixed[group * per_group:(group + 1) * per_group]
                r, p = row_nonzeros(rng, int(row), ccap_degree, own, fixed, own_share)
                rows += r
                picks += p
        else:
            # Half of the set that the next even window brings, so that the
            # window before closes on C-row capacity and this one stays below it
            extra = sets[(number + 1) // 2 % 2][:max(1, others // 2)]
            group_of.update(zip(extra.tolist(), rng.integers(0, clusters, len(extra)).tolist()))
            pool = len(fixed) + number * b_cap + np.arange(b_cap)
            key_group = np.arange(b_cap) * clusters // b_cap
            for row, group in group_of.items():
                own = pool[key_group == group]
                r, p = row_nonzeros(rng, int(row), bcap_degree, own, pool, own_share)
                rows += r
                picks += p
            for key in sorted(set(pool.tolist()) - set(picks)):
                group = key_group[key - pool[0]]
                holders = [row for row, g in group_of.items() if g == group] or list(group_of)
                rows.append(int(rng.choice(holders)))
                picks.append(key)
        if number == 0:
            rows, picks = group_order(rng, rows, picks, group_of)
        else:
            order = rng.permutation(len(rows))
            # A row the window before does not hold comes first
            first = int(np.flatnonzero(np.asarray(rows)[order] == extra[0])[0])
            order[[0, first]] = order[[first, 0]]
            rows = np.asarray(rows)[order]
            picks = np.asarray(picks)[order]
        okeys.append(np.asarray(rows))
        ckeys.append(np.asarray(picks))
        assert len(rows) <= b.cfg.window_nnz
    key_count = len(fixed) + spec.windows * b_cap
    return np.concatenate(okeys), np.concatenate(ckeys), recurring + 2 * others, key_count


def move_job(b, spec):
    from .cases import build_job, sequence_idx
    cfg = b.cfg
    fmt = fm.fmt_of(spec.fmt)
    level = cfg.n_clusters * tm.c_rows_level(cfg, spec.k, tm.C_LEVEL_RESET)
    b_cap = cfg.b_rows_cap(spec.k, fmt.nbytes)
    if spec.close == CLOSE_MIXED:
        rows, keys, row_count, key_count = mixed_stream(b, spec, level, b_cap)
        order, cmask = 4, 0b0101
        extents = [4, 4, -(-key_count // 4) + 1, -(-row_count // 4) + 1]
    elif spec.close == CLOSE_CCAP:
        rows, keys, row_count, key_count = ccap_stream(b, spec, level, b_cap)
        order, cmask = 3, 0b010
        extents = [8, key_count + 3, -(-row_count // 8) + 1]
    else:
        rows, keys, row_count, key_count = bcap_stream(b, spec, level, b_cap)
        order, cmask = 4, 0b0101
        extents = [4, 4, -(-key_count // 4) + 1, -(-row_count // 4) + 1]
    # Rows and keys get scattered labels within their extents
    cmodes = [m for m in range(order) if cmask >> m & 1]
    fmodes = [m for m in range(order) if not cmask >> m & 1]
    p_c = int(np.prod([extents[m] for m in cmodes]))
    p_f = int(np.prod([extents[m] for m in fmodes]))
    row_label = b.rng.permutation(p_f)[:row_count]
    key_label = b.rng.permutation(p_c)[:key_count]
    idx = sequence_idx(order, extents, key_label[keys], row_label[rows], cmask)
    job = build_job(b, order, cmask, spec.k, spec.fmt, len(rows), extents=extents, idx=idx,
                    c_pad=int(b.rng.integers(0, 2)))
    return job


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def write_regs(b, regs, budget):
    for ofs, value in ((CSR_PART_MOVE_COST, regs.move_cost), (CSR_PART_LBAL, regs.lambda_bal),
                       (CSR_PART_CAP, regs.cap), (CSR_PART_BUDGET, budget)):
        b.csr_wr(ofs, value)
        b.csr_rd(ofs, value, 0xFFFF)


def move_mem_cfg(b, memory=None):
    """Random latency and heavy backpressure, with reordering in most seeds."""
    if memory is not None:
        b.mem_cfg(*memory)
        return
    lat_min = int(b.rng.integers(1, 60))
    lat_max = lat_min + int(b.rng.integers(20, 240))
    backpressure = int(b.rng.choice([10, 25, 40, 50]))
    reorder = int(b.rng.random() < 0.75)
    b.mem_cfg(lat_min, lat_max, 1, backpressure, reorder)


def run_with_changes(b, job, changes):
    """Start the job, write the PART registers at the given cycle gaps, then wait."""
    b.csr_wr(CSR_RING_HEAD, 1)
    for gap, regs, budget in changes:
        b.line("wait %d" % gap)
        write_regs(b, regs, budget)
    b.line("wait_done %d" % max_cycles([job], b.cfg))
    b.csr_rd(CSR_STATUS, STATUS_INIT, 0xF7)
    b.csr_rd(CSR_RING_TAIL, 1, 0x3F)
    b.csr_rd(CSR_IRQ_STATUS, 0x1, 0x1)
    b.csr_wr(CSR_IRQ_STATUS, 0x3)


def case_moves(spec):
    def build(b):
        job = move_job(b, spec)
        if spec.close == CLOSE_MIXED:
            windows = job_windows(job, b.cfg)
            assert len(windows) == spec.windows
            for window in windows[:-1]:
                cause = CLOSE_CCAP if window.number % 2 == 0 else CLOSE_BCAP
                assert cause in window.causes, (window.number, window.causes)
        else:
            check_windows(b, job, spec.windows, spec.close)
        report = predict(job, b.cfg, spec.regs, spec.budget)
        b.new_ring()
        b.add_job(job)
        write_regs(b, spec.regs, spec.budget)
        if spec.yield_bit:
            b.csr_wr(CSR_PART_CTRL, 1)
            b.csr_rd(CSR_PART_CTRL, 1, 0x1)
        move_mem_cfg(b, spec.memory)
        moved = list(dict.fromkeys(report["moved_rows"]))
        others = [int(okey) for okey in np.unique(job.okeys()) if int(okey) not in set(moved)]
        b.trace_order(job, (moved + others)[:TRACED_ROWS])
        b.start_ring()
        if spec.changes:
            run_with_changes(b, job, spec.changes)
        else:
            b.run_jobs(1, [job])
        b.read_counters(job)
        # Register writes during the job take effect at a window the port
        # cannot see, and YIELD stops refinement when the compute side
        # waits, so only the bound on C_MOVE holds there
        predicted = not spec.changes and not spec.yield_bit
        b.move_check = {
            "required": 1 if predicted and report["exact_moves"] + report["settled_moves"] else 0,
            "exact_job": predicted and report["exact_windows"] == len(report["windows"]),
            "upper": report["upper"],
            "model_moves": report["moves"],
            "exact_moves": report["exact_moves"],
            "exact_windows": report["exact_windows"],
            "settled_moves": report["settled_moves"],
            "windows": len(report["windows"]),
            "model_evictions": report["evictions"],
            "registers_change": bool(spec.changes) or spec.yield_bit,
        }
        b.finish()
    return build


LOW_BALANCE = pm.Regs(lambda_bal=0x0001, cap=0x0200, move_cost=0)
HIGH_BALANCE = pm.Regs(lambda_bal=0x0010, cap=0x0200, move_cost=0)
LOW_CAP = pm.Regs(lambda_bal=0x0001, cap=0x0110, move_cost=0)
RESET = pm.RESET_REGS
BUDGET_FULL = 0xFFFF
BUDGET_RESET = 0x0200

NO_MOVE = pm.Regs(lambda_bal=0x0010, cap=0x0200, move_cost=0xFFFF)

# Register writes during the job: cycles after the previous write, registers
DURING_JOB = (
    (2000, LOW_BALANCE, BUDGET_FULL),
    (4000, HIGH_BALANCE, BUDGET_FULL),
    (4000, LOW_CAP, BUDGET_FULL),
    (4000, LOW_BALANCE, 0),
    (4000, LOW_BALANCE, BUDGET_FULL),
)

# name, spec, seeds
FAMILIES = [
    ("move_fp32_k511_ccap_lowbal",
     MoveSpec("fp32", 511, CLOSE_CCAP, 6, LOW_BALANCE, BUDGET_FULL, 0.25, degree=12), 3),
    ("move_fp32_k511_ccap_highbal",
     MoveSpec("fp32", 511, CLOSE_CCAP, 5, HIGH_BALANCE, BUDGET_FULL, 0.5, degree=12,
              own=0.9), 2),
    ("move_fp32_k511_ccap_lowcap",
     MoveSpec("fp32", 511, CLOSE_CCAP, 5, LOW_CAP, BUDGET_FULL, 0.5, degree=12, own=0.9), 1),
    ("move_fp32_k511_bcap_lowbal",
     MoveSpec("fp32", 511, CLOSE_BCAP, 5, LOW_BALANCE, BUDGET_FULL, 0.5, degree=24), 2),
    ("move_fp32_k511_mixed_lowbal",
     MoveSpec("fp32", 511, CLOSE_MIXED, 6, LOW_BALANCE, BUDGET_FULL, 0.3, degree=12), 2),
    ("move_fp32_k511_ccap_bounce",
     MoveSpec("fp32", 511, CLOSE_CCAP, 6, LOW_BALANCE, BUDGET_FULL, 0.5, degree=12, own=0.9,
              bounce=True), 2),
    ("move_fp32_k511_ccap_slowmem",
     MoveSpec("fp32", 511, CLOSE_CCAP, 6, LOW_BALANCE, BUDGET_FULL, 0.5, degree=12, own=0.9,
              bounce=True, memory=(200, 400, 1, 50, 1)), 1),
    ("move_fp32_k511_ccap_budget0",
     MoveSpec("fp32", 511, CLOSE_CCAP, 5, LOW_BALANCE, 0, 0.5, degree=12, own=0.9), 1),
    ("move_fp32_k511_ccap_regwrites",
     MoveSpec("fp32", 511, CLOSE_CCAP, 6, NO_MOVE, BUDGET_FULL, 0.5, degree=12, own=0.9,
              changes=DURING_JOB), 2),
    ("move_fp32_k511_ccap_yield",
     MoveSpec("fp32", 511, CLOSE_CCAP, 6, LOW_BALANCE, BUDGET_FULL, 0.5, degree=12, own=0.9,
              yield_bit=True), 1),
    ("move_fp32_k497_ccap_evict",
     MoveSpec("fp32", 497, CLOSE_CCAP, 6, LOW_BALANCE, BUDGET_FULL, 0.3, evict=True,
              degree=12), 2),
    ("move_fp32_k511_ccap_resetregs",
     MoveSpec("fp32", 511, CLOSE_CCAP, 5, RESET, BUDGET_RESET, 0.5, degree=12), 2),
    ("move_bf16_k383_bcap_lowbal",
     MoveSpec("bf16", 383, CLOSE_BCAP, 4, LOW_BALANCE, BUDGET_FULL, 0.5), 2),
    ("move_fp16_k129_ccap_highbal",
     MoveSpec("fp16", 129, CLOSE_CCAP, 4, HIGH_BALANCE, BUDGET_FULL, 0.3), 2),
    ("move_e4m3_k33_ccap_lowbal",
     MoveSpec("e4m3", 33, CLOSE_CCAP, 4, LOW_BALANCE, BUDGET_FULL, 0.3), 2),
    ("move_e5m2_k511_ccap_lowbal",
     MoveSpec("e5m2", 511, CLOSE_CCAP, 4, LOW_BALANCE, BUDGET_FULL, 0.3, degree=12), 2),
    ("move_int8_k255_ccap_highbal",
     MoveSpec("int8", 255, CLOSE_CCAP, 4, HIGH_BALANCE, BUDGET_FULL, 0.3), 2),
]

SEED_NAMES = ["seed1", "seed2", "seed3"]

# Short cases for CI, under a minute each in their build
MOVE_CI = {"move_fp32_k511_ccap_lowbal_seed1", "move_fp32_k511_bcap_lowbal_seed2",
           "move_fp32_k511_ccap_budget0_seed1"}
MOVE_SMALL_CI = {"move_fp32_k511_ccap_lowbal_seed1", "move_fp32_k511_mixed_lowbal_seed1",
                 "move_fp32_k511_ccap_bounce_seed1"}


def move_cases():
    """(name, build, group, note) of every moved-row case."""
    entries = []
    for family, spec, seeds in FAMILIES:
        for seed in SEED_NAMES[:seeds]:
            closes = {CLOSE_CCAP: "C-row capacity", CLOSE_BCAP: "B-row capacity",
                      CLOSE_MIXED: "C-row and B-row capacity in turn"}
            note = "%s, k = %d, %d windows closing on %s, %d%% of rows change key group" % (
                spec.fmt, spec.k, spec.windows, closes[spec.close], round(100 * spec.shift))
            entries.append(("%s_%s" % (family, seed), case_moves(spec), "move", note))
    return entries
