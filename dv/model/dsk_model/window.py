# =============================================================================
# window.py : reorder windows, close causes and carry-over
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

CLOSE_NNZ = "nnz"
CLOSE_BCAP = "bcap"
CLOSE_CCAP = "ccap"
CLOSE_END = "end"


@dataclass(frozen=True)
class Config:
    n_clusters: int = 8
    window_nnz: int = 2048
    rc_lines: int = 16 * 256
    acc_lines: int = 4 * 128
    lanes: int = 16

    def b_lines(self, k, nbytes):
        return -(-k * nbytes // 64)

    def c_lines(self, k):
        return -(-k // 16)

    def b_rows_cap(self, k, nbytes):
        return self.rc_lines // self.b_lines(k, nbytes)

    def c_rows_cap(self, k):
        return self.acc_lines // self.c_lines(k)


PRODUCT = Config()
PNR = Config(n_clusters=2, window_nnz=512)


@dataclass
class Window:
    number: int
    start: int
    nnz: int = 0
    # Row ids and key ids in order of first appearance
    row_keys: list = field(default_factory=list)
    key_keys: list = field(default_factory=list)
    row_of: list = field(default_factory=list)
    key_of: list = field(default_factory=list)
    causes: tuple = ()
    carried: list = field(default_factory=list)

    @property
    def rows(self):
        return len(self.row_keys)

    @property
    def keys(self):
        return len(self.key_keys)

    def row_degrees(self):
        return np.bincount(np.asarray(self.row_of, dtype=np.int64), minlength=self.rows)


def split_windows(ckeys, okeys, k, nbytes, cfg=PRODUCT):
    """Close windows as the hardware does, hash-set fullness aside.

    A window's causes hold every close cause the rules allow for it, so a
    window ending at the nonzero limit on the final nonzero lists both.
    """
    b_cap = cfg.b_rows_cap(k, nbytes)
    c_cap = cfg.n_clusters * cfg.c_rows_cap(k)
    windows = []
    total = len(ckeys)
    current = None
    rows = {}
    keys = {}
    for n in range(total):
        ckey = int(ckeys[n])
        okey = int(okeys[n])
        if current is not None:
            new_key = ckey not in keys
            new_row = okey not in rows
            early = []
            if new_key and len(keys) + 1 > b_cap:
                early.append(CLOSE_BCAP)
            if new_row and len(rows) + 1 > c_cap:
                early.append(CLOSE_CCAP)
            if early:
                current.causes = tuple(early)
                current = None
        if current is None:
            current = Window(number=len(windows), start=n)
            windows.append(current)
            rows = {}
            keys = {}
        if okey not in rows:
            rows[okey] = len(current.row_keys)
            current.row_keys.append(okey)
        if ckey not in keys:
            keys[ckey] = len(current.key_keys)
            current.key_keys.append(ckey)
        current.row_of.append(rows[okey])
        current.key_of.append(keys[ckey])
        current.nnz += 1
        if current.nnz == cfg.window_nnz:
            current.causes = (CLOSE_NNZ, CLOSE_END) if n == total - 1 else (CLOSE_NNZ,)
            current = None
    if current is not None:
        current.causes = (CLOSE_END,)
    for before, after in zip(windows, windows[1:]):
        previous = set(before.row_keys)
        after.carried = [okey in previous for okey in after.row_keys]
    if windows:
        windows[0].carried = [False] * windows[0].rows
    return windows


def merge_count(windows):
    """C rows merged: one per run of consecutive windows holding the row."""
    merges = 0
    for index, window in enumerate(windows):
        following = set(windows[index + 1].row_keys) if index + 1 < len(windows) else set()
        merges += sum(1 for okey in window.row_keys if okey not in following)
    return merges


def counter_limits(windows):
    """Expected WINDOWS, WIN_KEYS and close-cause counters as (low, high)."""
    limits = {
        "WINDOWS": (len(windows), len(windows)),
        "WIN_KEYS": (sum(w.keys for w in windows),) * 2,
        "MERGES": (merge_count(windows),) * 2,
    }
    for name, cause in (("CLOSE_NNZ", CLOSE_NNZ), ("CLOSE_BCAP", CLOSE_BCAP),
                        ("CLOSE_CCAP", CLOSE_CCAP)):
        sure = sum(1 for w in windows if w.causes == (cause,))
        maybe = sum(1 for w in windows if cause in w.causes)
        limits[name] = (sure, maybe)
    limits["CLOSE_HASH"] = (0, 0)
    return limits


def summary(windows):
    keys = np.array([w.keys for w in windows]) if windows else np.zeros(1)
    rows = np.array([w.rows for w in windows]) if windows else np.zeros(1)
    sizes = np.array([w.nnz for w in windows]) if windows else np.zeros(1)
    carried = np.array([sum(w.carried) for w in windows]) if windows else np.zeros(1)
    causes = {}
    for window in windows:
        causes[window.causes[0]] = causes.get(window.causes[0], 0) + 1
    return {
        "windows": len(windows),
        "nnz": stats(sizes),
        "keys": stats(keys),
        "rows": stats(rows),
        "carried": stats(carried),
        "key_sum": int(keys.sum()) if windows else 0,
        "causes": causes,
        "merges": merge_count(windows),
    }


def stats(values):
    values = np.asarray(values, dtype=np.float64)
    return {
        "min": float(values.min()),
        "mean": float(values.mean()),
        "max": float(values.max()),
    }
