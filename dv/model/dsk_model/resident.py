# =============================================================================
# resident.py : rows kept resident across windows and moved
# =============================================================================

import numpy as np

from .build import job_windows
from .window import CLOSE_BCAP, CLOSE_CCAP, CLOSE_NNZ

TRACED_ROWS = 24


def check_windows(b, job, count, cause):
    windows = job_windows(job, b.cfg)
    assert len(windows) == count, (len(windows), count)
    assert all(cause in w.causes for w in windows[:-1]), [w.causes for w in windows]
    return windows


def run_traced(b, job, rows):
    from .cases import single_run
    rows = list(rows)[:TRACED_ROWS]
    b.new_ring()
    b.add_job(job)
    b.trace_order(job, rows)
    single_run(b, [job])


# -----------------------------------------------------------------------------
# Evicted rows return
# -----------------------------------------------------------------------------
def case_evict_return(k, sets, rounds, per_row=2):
    """Row sets A, B, C, A, B, C: each window evicts the rows of the window
    two before, and the next window holds them again.

    Two compute-side windows of C-row-level rows fill every accumulator slot
    at the reset C level, so the third window finds no free slot. The window
    that brings a set back fills while the window before it evicts that set,
    which is the fill-time lookup of a row that leaves before its walk.
    """
    def build(b):
        from .cases import build_job, c_rows_window, sequence_idx
        rows = c_rows_window(b.cfg, k)
        groups = [number * rows + b.rng.permutation(rows) for number in range(sets)]
        okeys = []
        for turn in range(sets * rounds):
            own = groups[turn % sets]
            extra = b.rng.choice(own, rows * (per_row - 1))
            okeys.append(np.concatenate([own[:1], b.rng.permutation(
                np.concatenate([own[1:], extra]))]))
        okeys = np.concatenate(okeys)
        keys = b.rng.integers(0, 32, len(okeys))
        extents = [-(-sets * rows // 16), 32, 16]
        idx = sequence_idx(3, extents, keys, okeys, 0b010)
        job = build_job(b, 3, 0b010, k, "fp32", len(okeys), extents=extents, idx=idx)
        check_windows(b, job, sets * rounds, CLOSE_CCAP)
        traced = [int(groups[0][i]) for i in range(TRACED_ROWS // 2)] + \
                 [int(groups[1][i]) for i in range(TRACED_ROWS // 2)]
        run_traced(b, job, traced)
    return build


# -----------------------------------------------------------------------------
# Carried rows whose keys move to another cluster
# -----------------------------------------------------------------------------
def case_moved_row(windows, movers):
    """Every window holds the same rows, in groups that each use their own
    keys, so each group gathers on one cluster. From window 1 on a few rows
    take most of their nonzeros on another group's keys, which makes moving
    them the gain the partitioner looks for. The windows close on B-row
    capacity with no new row, so after the move no cluster needs a slot again
    and the moved rows' old partials can only drain as their window leaves
    the compute side.
    """
    def build(b):
        from .cases import build_job, sequence_idx
        k = 512
        cfg = b.cfg
        groups = cfg.n_clusters
        per_group = 4
        rows = groups * per_group
        b_cap = cfg.b_rows_cap(k, 4)
        keys_per_group = b_cap // groups
        rng = b.rng
        moving = [g * per_group for g in range(min(movers, groups))]
        okeys = []
        ckeys = []
        for number in range(windows):
            base = number * b_cap
            win_rows = []
            win_keys = []
            for group in range(groups):
                own_keys = base + group * keys_per_group + np.arange(keys_per_group)
                for member in range(per_group):
                    row = group * per_group + member
                    if row in moving and number > 0:
                        target = (group + 1) % groups
                        far = base + target * keys_per_group + rng.integers(0, keys_per_group, 6)
                        near = rng.choice(own_keys, 1)
                        row_keys = np.concatenate([far, near])
                    else:
                        row_keys = rng.choice(own_keys, 3)
                    win_rows += [row] * len(row_keys)
                    win_keys += list(row_keys)
                # Every key of the group appears, so the window closes on B rows
                spare = [key for key in own_keys if key not in set(win_keys)]
                win_rows += list(group * per_group + rng.integers(0, per_group, len(spare)))
                win_keys += spare
            order = rng.permutation(len(win_rows))
            okeys.append(np.asarray(win_rows)[order])
            ckeys.append(np.asarray(win_keys)[order])
        # One key of the next window's set closes each window on B-row capacity
        okeys = np.concatenate(okeys)
        ckeys = np.concatenate(ckeys)
        extents = [groups, windows * b_cap, per_group]
        idx = sequence_idx(3, extents, ckeys, okeys, 0b010)
        job = build_job(b, 3, 0b010, k, "fp32", len(okeys), extents=extents, idx=idx)
        check_windows(b, job, windows, CLOSE_BCAP)
        run_traced(b, job, moving + [row for row in range(rows) if row not in moving])
    return build


# -----------------------------------------------------------------------------
# Every nonzero in its own row at k = 1
# -----------------------------------------------------------------------------
def case_own_rows(windows):
    """k = 1, each nonzero its own output row, windows of WINDOW_NNZ rows.

    Two compute-side windows fill every accumulator slot, so each later
    window evicts a whole window of rows while its own rows enter the
    resident-row index.
    """
    def build(b):
        from .cases import build_job, sequence_idx, single_run
        nnz = windows * b.cfg.window_nnz
        rows = b.rng.permutation(nnz)
        keys = b.rng.integers(0, 64, nnz)
        extents = [-(-nnz // 64), 64, 64]
        idx = sequence_idx(3, extents, keys, rows, 0b010)
        job = build_job(b, 3, 0b010, 1, "fp32", nnz, extents=extents, idx=idx)
        check_windows(b, job, windows, CLOSE_NNZ)
        single_run(b, [job])
    return build


# -----------------------------------------------------------------------------
# Registry entries
# -----------------------------------------------------------------------------
RESIDENT_CI = {"resident_evict_return_k512", "resident_moved_row"}
RESIDENT_SMALL_CI = {"resident_evict_return_k512", "resident_moved_row", "resident_own_rows_k1"}


def resident_cases():
    """(name, build, group, note) of every residency case."""
    return [
        ("resident_evict_return_k512", case_evict_return(512, 3, 2), "resident",
         "row sets A, B, C, A, B, C: evicted rows return in the next window"),
        ("resident_evict_return_k128", case_evict_return(128, 3, 3), "resident",
         "row sets A, B, C three times at k = 128"),
        ("resident_moved_row", case_moved_row(4, 2), "resident",
         "carried rows whose keys move to another group, no slot demand after"),
        ("resident_own_rows_k1", case_own_rows(3), "resident",
         "k = 1, every nonzero in its own row over three full windows"),
    ]
