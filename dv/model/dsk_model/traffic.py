# =============================================================================
# traffic.py : read traffic and MAC-busy ceiling per job
# =============================================================================

import dataclasses
import math
from collections import deque
from dataclasses import dataclass

import numpy as np

from . import window as wm

C_LEVEL_RESET = 4
INDEX_BYTES = 4


# -----------------------------------------------------------------------------
# Victim policies
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class Policy:
    """Victim order for resident rows.

    kind is one of:
      next    a row leaves as soon as the next window does not hold it
      lru     oldest latest window first, then oldest last touch
      decay   lowest decayed use count first (factor per window)
      class   per-class FIFO queues, class = saturated window count at entry
      clock   second chance: rows in opening order, a protected row goes to
              the tail, the first other row is the victim
      ring    class queues with second chance: a row is queued once, in
              class 0 when it opens; the lowest class is passed first, a
              protected row goes to the tail of its class and a row whose
              class has risen to the tail of that class
      belady  longest next use first (bound, not buildable)
    """
    kind: str = "lru"
    factor: float = 0.97
    classes: int = 4

    @property
    def label(self):
        if self.kind == "decay":
            return "decay %.2f" % self.factor
        if self.kind == "class":
            return "class x%d" % self.classes
        return self.kind


# dsk_sched's order is "ring", dsk_rowcache's "class" with claims in key order
C_POLICY = Policy("ring", classes=4)
B_POLICY = Policy("class", classes=4)


class Resident:
    """Resident rows of one store (one cluster's slots or the row cache)."""

    def __init__(self, capacity, policy):
        self.capacity = capacity
        self.policy = policy
        self.latest = {}
        self.touch = {}
        self.score = {}
        self.count = {}
        self.queues = [deque() for _ in range(max(policy.classes, 1))]
        self.ring = deque()
        self.opened = {}
        self.sequence = 0

    def __contains__(self, key):
        return key in self.latest

    def __len__(self):
        return len(self.latest)

    def use(self, key, window):
        previous = self.latest.get(key)
        if previous is None:
            self.score[key] = 1.0
            self.count[key] = 1
            self.ring.append((key, self.sequence))
            self.opened[key] = self.sequence
            if self.policy.kind == "ring":
                self.queues[0].append((key, self.sequence))
        elif previous != window:
            decay = self.policy.factor ** (window - previous)
            self.score[key] = self.score[key] * decay + 1.0
            self.count[key] += 1
        self.latest[key] = window
        self.sequence += 1
        self.touch[key] = self.sequence

    def retire(self, window):
        """Rows whose latest window is this one enter their class queue."""
        if self.policy.kind != "class":
            return
        top = self.policy.classes - 1
        for key, latest in self.latest.items():
            if latest == window:
                self.queues[min(self.count[key] - 1, top)].append((key, window))

    def remove(self, key):
        del self.latest[key]
        del self.touch[key]
        del self.score[key]
        del self.count[key]
        self.opened.pop(key, None)

    def victim(self, window, protected, next_use=None):
        """Row to evict, or None when every row is protected."""
        kind = self.policy.kind
        if kind == "class":
            # Entries of rows used or drained since they queued are dropped at the head
            for queue in self.queues:
                while queue and self.latest.get(queue[0][0]) != queue[0][1]:
                    queue.popleft()
                if queue and queue[0][0] not in protected:
                    return queue.popleft()[0]
            kind = "lru"
        if kind == "ring":
            top = self.policy.classes - 1
            for number, queue in enumerate(self.queues):
                for _ in range(len(queue)):
                    key, opened = queue.popleft()
                    if self.opened.get(key) != opened:
                        continue
                    rank = min(self.count[key] - 1, top)
                    if key in protected or rank != number:
                        self.queues[rank].append((key, opened))
                        continue
                    return key
            kind = "lru"
        if kind == "clock":
            # Every resident row is passed at most once
            for _ in range(len(self.ring)):
                key, opened = self.ring.popleft()
                if self.opened.get(key) != opened:
                    continue
                if key in protected:
                    self.ring.append((key, opened))
                    continue
                return key
            kind = "lru"
        candidates = [key for key in self.latest if key not in protected]
        if not candidates:
            return None
        if kind in ("lru", "next"):
            return min(candidates, key=lambda key: (self.latest[key], self.touch[key]))
        if kind == "decay":
            factor = self.policy.factor
            return min(candidates, key=lambda key: (
                self.score[key] * factor ** (window - self.latest[key]),
                self.latest[key], self.touch[key]))
        if kind == "belady":
            return max(candidates, key=lambda key: (next_use(key), -self.touch[key]))
        raise ValueError(kind)


# -----------------------------------------------------------------------------
# Windows at a C-row level
# -----------------------------------------------------------------------------
def c_rows_level(cfg, k, c_level):
    return cfg.c_rows_cap(k) * c_level // 8


def level_windows(job, cfg=wm.PRODUCT, c_level=C_LEVEL_RESET):
    """Windows closing at N_CLUSTERS x c_rows_level C rows.

    The window model takes its C-row limit from acc_lines, so it is given
    an accumulator of exactly c_rows_level rows per cluster.
    """
    level = c_rows_level(cfg, job.k, c_level)
    sized = dataclasses.replace(cfg, acc_lines=level * cfg.c_lines(job.k))
    return wm.split_windows(job.ckeys(), job.okeys(), job.k, job.fmt.nbytes, sized)


def next_uses(windows, attribute):
    """Per key, the ascending list of windows that hold it."""
    uses = {}
    for window in windows:
        for key in getattr(window, attribute):
            uses.setdefault(key, []).append(window.number)
    return uses


def next_after(uses, key, window):
    windows = uses[key]
    position = np.searchsorted(windows, window, side="right")
    return windows[position] if position < len(windows) else math.inf


# -----------------------------------------------------------------------------
# Row placement
# -----------------------------------------------------------------------------
def sticky_placement(windows, cfg, k):
    """Placement that keeps recurring rows on their resident cluster.

    Carried rows stay put. A row resident from an older window returns to
    its cluster when that cluster has room. Every other row goes to the
    least-loaded cluster with room. Room is c_rows_cap minus the previous
    window's rows on the cluster, a row in both windows counting once.
    """
    room_cap = cfg.c_rows_cap(k)
    home = {}
    placements = []
    previous = {}
    for window in windows:
        degree = window.row_degrees()
        used = np.zeros(cfg.n_clusters, dtype=np.int64)
        for cluster in previous.values():
            used[cluster] += 1
        own = np.zeros(cfg.n_clusters, dtype=np.int64)
        load = np.zeros(cfg.n_clusters, dtype=np.int64)
        placement = np.full(window.rows, -1, dtype=np.int64)
        for row, okey in enumerate(window.row_keys):
            if okey in previous:
                placement[row] = previous[okey]
                load[placement[row]] += degree[row]
                own[placement[row]] += 1
        for row, okey in enumerate(window.row_keys):
            if placement[row] >= 0:
                continue
            cluster = home.get(okey, -1)
            if cluster < 0 or used[cluster] >= room_cap:
                room = np.flatnonzero(used < room_cap)
                if len(room) == 0:
                    # Above C_LEVEL 4 the older window may have to drain first
                    room = np.flatnonzero(own < room_cap)
                cluster = int(room[np.argmin(load[room])])
            placement[row] = cluster
            used[cluster] += 1
            own[cluster] += 1
            load[cluster] += degree[row]
        current = {okey: int(placement[row]) for row, okey in enumerate(window.row_keys)}
        home.update(current)
        placements.append(placement)
        previous = current
    return placements


# -----------------------------------------------------------------------------
# C merges under output-row residency
# -----------------------------------------------------------------------------
class RowResidency:
    """Resident output rows of every cluster, window by window."""

    def __init__(self, cfg, k, policy=C_POLICY, windows=None):
        self.capacity = cfg.c_rows_cap(k)
        self.policy = policy
        self.stores = [Resident(self.capacity, policy) for _ in range(cfg.n_clusters)]
        self.where = {}
        self.uses = next_uses(windows, "row_keys") if policy.kind == "belady" else None
        self.older = set()
        self.merges = 0
        self.moves = 0
        self.evictions = 0
        self.serialized = 0

    def cluster_of(self, okey):
        return self.where.get(okey, -1)

    def drain(self, okey):
        self.stores[self.where.pop(okey)].remove(okey)
        self.merges += 1

    def schedule(self, window, placement):
        number = window.number
        current = set(window.row_keys)
        protected = self.older | current
        where = self.where
        if self.policy.kind == "next":
            for okey, cluster in list(where.items()):
                if self.stores[cluster].latest[okey] < number - 1:
                    self.drain(okey)

        # Leaving lists drain first
        for row, okey in enumerate(window.row_keys):
            old = where.get(okey)
            if old is not None and old != placement[row]:
                self.drain(okey)
                self.moves += 1

        # Resident rows are claimed before any slot opens
        for okey in window.row_keys:
            if okey in where:
                self.stores[where[okey]].use(okey, number)

        for row, okey in enumerate(window.row_keys):
            cluster = int(placement[row])
            store = self.stores[cluster]
            if okey not in store and len(store) >= self.capacity:
                victim = store.victim(number, protected,
                                      lambda key: next_after(self.uses, key, number))
                if victim is None:
                    # The slot waits for the older window to finish
                    victim = store.victim(number, current,
                                          lambda key: next_after(self.uses, key, number))
                    self.serialized += 1
                self.drain(victim)
                self.evictions += 1
            store.use(okey, number)
            where[okey] = cluster
        for store in self.stores:
            store.retire(number - 1)
        self.older = current

    def finish(self):
        """Drain every row at the end of the job."""
        for okey in list(self.where):
            self.drain(okey)
        return {"merges": self.merges, "moves": self.moves, "evictions": self.evictions,
                "serialized": self.serialized}


def c_merges(windows, placements, cfg, k, policy=C_POLICY):
    """Rows drained to dsk_wb, and how many of them were moves or evictions."""
    residency = RowResidency(cfg, k, policy, windows)
    for window, placement in zip(windows, placements):
        residency.schedule(window, placement)
    return residency.finish()


# -----------------------------------------------------------------------------
# B fetches under row-cache retention
# -----------------------------------------------------------------------------
def b_fetches(windows, cfg, k, nbytes, policy=B_POLICY, claims="order"):
    """Row fetches, and evictions forced onto rows of the older window.

    claims "order" assigns a window's keys in key-id order as dsk_rowcache
    does, so a row that a later key of the same window would hit can be
    taken as a victim first. "first" claims every hit of the window before
    its first allocation.
    """
    capacity = cfg.b_rows_cap(k, nbytes)
    store = Resident(capacity, policy)
    uses = next_uses(windows, "key_keys") if policy.kind == "belady" else None
    fetches = forced = 0
    older = set()
    for window in windows:
        number = window.number
        current = set(window.key_keys)
        if policy.kind == "next":
            for ckey in [key for key in store.latest if store.latest[key] < number - 1]:
                store.remove(ckey)
        if claims == "first":
            for ckey in window.key_keys:
                if ckey in store:
                    store.use(ckey, number)
            protected = older | current
        else:
            protected = set(older)

        for ckey in window.key_keys:
            protected.add(ckey)
            if store.latest.get(ckey) == number:
                continue
            if ckey in store:
                store.use(ckey, number)
                continue
            fetches += 1
            if len(store) >= capacity:
                victim = store.victim(number, protected,
                                      lambda key: next_after(uses, key, number))
                if victim is None:
                    # The older window's claim yields once its reads are done
                    victim = store.victim(number, current,
                                          lambda key: next_after(uses, key, number))
                    forced += 1
                store.remove(victim)
            store.use(ckey, number)
        store.retire(number - 1)
        older = current
    return {"fetches": fetches, "forced": forced}


# -----------------------------------------------------------------------------
# Read beats and ceiling
# -----------------------------------------------------------------------------
def compute_cycles(windows, cfg, k, fmt):
    """Lane-group cycles of every MAC operation over N_CLUSTERS clusters."""
    products = 1 << fmt.prod_log2
    b_lines = cfg.b_lines(k, fmt.nbytes)
    cycles_per_op = max(cfg.c_lines(k), products * b_lines)
    operations = 0
    for window in windows:
        degree = window.row_degrees()
        operations += int(np.sum(-(-degree // products)))
    return operations * cycles_per_op / cfg.n_clusters


def read_beats(job, cfg=wm.PRODUCT, c_level=C_LEVEL_RESET, c_policy=C_POLICY,
               b_policy=B_POLICY, placement="model", windows=None, parts=None):
    """Read beats of a job and the MAC-busy ceiling they allow.

    placement "model" runs the model partition with the residency model as
    its directory, "sticky" the faster placement of sticky_placement.
    """
    if windows is None:
        windows = level_windows(job, cfg, c_level)
    k = job.k
    nbytes = job.fmt.nbytes
    if placement == "model":
        from . import partition as pm
        residency = RowResidency(cfg, k, c_policy, windows)
        found = pm.partition_job(windows, cfg, k, residency=residency)
        if parts is not None:
            parts.extend(found)
        c = residency.finish()
    else:
        c = c_merges(windows, sticky_placement(windows, cfg, k), cfg, k, c_policy)
    b = b_fetches(windows, cfg, k, nbytes, b_policy)
    coord = -(-job.nnz * (job.order * INDEX_BYTES + nbytes) // 64)
    b_lines = b["fetches"] * cfg.b_lines(k, nbytes)
    c_lines = c["merges"] * cfg.c_lines(k)
    total = coord + b_lines + c_lines
    compute = compute_cycles(windows, cfg, k, job.fmt)
    key_sum = sum(w.keys for w in windows)
    return {
        "windows": len(windows),
        "c_level": c_level,
        "c_policy": c_policy.label,
        "b_policy": b_policy.label,
        "coord_beats": coord,
        "b_fetches": b["fetches"],
        "b_forced": b["forced"],
        "b_lines": b_lines,
        "merges": c["merges"],
        "moves": c["moves"],
        "evictions": c["evictions"],
        "serialized": c["serialized"],
        "c_lines": c_lines,
        "read_beats": total,
        "compute_cycles": compute,
        "key_sum": key_sum,
        "b_read_ratio": b["fetches"] / key_sum if key_sum else 0.0,
        "ceiling": min(1.0, compute / total) if total else 1.0,
    }


def mac_busy_ceiling(job, cfg=wm.PRODUCT, c_level=C_LEVEL_RESET):
    """Compute cycles over read beats at the reset policies, at most 1."""
    return read_beats(job, cfg, c_level)["ceiling"]


def job_figures(job, cfg=wm.PRODUCT, c_level=C_LEVEL_RESET):
    """Window, traffic and partition figures of a throughput tensor."""
    windows = level_windows(job, cfg, c_level)
    parts = []
    figures = read_beats(job, cfg, c_level, windows=windows, parts=parts)
    figures["summary"] = wm.summary(windows)
    figures["distinct_keys"] = int(len(np.unique(job.ckeys())))
    figures["distinct_rows"] = int(len(np.unique(job.okeys())))
    applies = [p["balance"] for p in parts if p["balance_applies"]]
    figures["partition"] = {
        "score": wm.stats([p["score"] for p in parts]),
        "seed_score": wm.stats([p["seed_score"] for p in parts]),
        "moves": wm.stats([p["moves"] for p in parts]),
        "passes": wm.stats([p["passes"] for p in parts]),
        "balance_windows": len(applies),
        "balance_over": sum(1 for ratio in applies if ratio > 1.15),
        "balance_max": max(applies) if applies else None,
        "balance_all": wm.stats([p["balance"] for p in parts]),
    }
    return figures
