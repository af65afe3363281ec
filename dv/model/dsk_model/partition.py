# =============================================================================
# partition.py : partition objective, BFS seed and refinement
# =============================================================================

from collections import deque
from dataclasses import dataclass

import numpy as np


@dataclass(frozen=True)
class Regs:
    """Partition registers as written, unsigned 8.8 where fractional."""
    alpha: int = 0x0100
    lambda_cut: int = 0x0100
    lambda_bal: int = 0x0004
    cap: int = 0x0126

    @property
    def weights(self):
        return self.alpha / 256.0, self.lambda_cut / 256.0, self.lambda_bal / 256.0

    @property
    def cap_ratio(self):
        return self.cap / 256.0


RESET_REGS = Regs()


class Graph:
    """Co-occurrence graph of one window: rows, keys, one edge per nonzero."""

    def __init__(self, row_of, key_of, rows, keys):
        self.row_of = np.asarray(row_of, dtype=np.int64)
        self.key_of = np.asarray(key_of, dtype=np.int64)
        self.rows = rows
        self.keys = keys
        self.nnz = len(self.row_of)
        self.row_degree = np.bincount(self.row_of, minlength=rows)
        self.key_degree = np.bincount(self.key_of, minlength=keys)
        # Chains in stream order
        self.row_chain = [[] for _ in range(rows)]
        self.key_chain = [[] for _ in range(keys)]
        for n in range(self.nnz):
            self.row_chain[self.row_of[n]].append(n)
            self.key_chain[self.key_of[n]].append(n)

    @staticmethod
    def of_window(window):
        return Graph(window.row_of, window.key_of, window.rows, window.keys)


# -----------------------------------------------------------------------------
# Objective
# -----------------------------------------------------------------------------
def majority_homes(graph, placement, n_clusters):
    """Home of each key: the cluster holding most of its edges, lowest on a tie."""
    homes = np.zeros(graph.keys, dtype=np.int64)
    for key in range(graph.keys):
        hist = np.bincount(placement[graph.row_of[graph.key_chain[key]]],
                           minlength=n_clusters)
        homes[key] = int(np.argmax(hist))
    return homes


def loads(graph, placement, n_clusters):
    return np.bincount(placement[graph.row_of], minlength=n_clusters).astype(np.int64)


def score(graph, placement, n_clusters, regs=RESET_REGS, homes=None):
    """F = ALPHA x internal - LAMBDA_CUT x cut - LAMBDA_B x sum (L_i - W/N)^2.

    Without homes, each key takes the home that maximizes F for the given row
    placement, which is the majority cluster of its edges.
    """
    placement = np.asarray(placement, dtype=np.int64)
    if homes is None:
        homes = majority_homes(graph, placement, n_clusters)
    homes = np.asarray(homes, dtype=np.int64)
    alpha, lambda_cut, lambda_bal = regs.weights
    internal = int(np.sum(placement[graph.row_of] == homes[graph.key_of]))
    cut = graph.nnz - internal
    load = loads(graph, placement, n_clusters)
    mean = graph.nnz / n_clusters
    balance = float(np.sum((load - mean) ** 2))
    return alpha * internal - lambda_cut * cut - lambda_bal * balance


# -----------------------------------------------------------------------------
# BFS seed
# -----------------------------------------------------------------------------
def seed(graph, n_clusters, row_cap, window_nnz, pinned=None):
    """Parallel BFS from min(rows, N) seed rows, each region capped at W / N.

    Pinned rows (carried from the previous window) start on their cluster
    and count as that region's seed. The remaining seeds are the heaviest
    unpinned rows, lowest row id first on a tie. A key of degree above
    WINDOW_NNZ / N is not expanded. Rows left over go, heaviest first, to
    the least-loaded cluster with accumulator room.
    """
    pinned = pinned or {}
    placement = np.full(graph.rows, -1, dtype=np.int64)
    load = np.zeros(n_clusters, dtype=np.int64)
    count = np.zeros(n_clusters, dtype=np.int64)
    share = graph.nnz / n_clusters
    expand_limit = window_nnz // n_clusters
    queues = [deque() for _ in range(n_clusters)]

    for row, cluster in sorted(pinned.items()):
        placement[row] = cluster
        load[cluster] += graph.row_degree[row]
        count[cluster] += 1
        queues[cluster].append(row)

    by_weight = sorted(range(graph.rows), key=lambda r: (-graph.row_degree[r], r))
    free = iter(r for r in by_weight if placement[r] < 0)
    seeds = min(graph.rows, n_clusters)
    have = sum(1 for q in queues if q)
    for cluster in range(n_clusters):
        if have >= seeds:
            break
        if queues[cluster]:
            continue
        row = next(free, None)
        if row is None:
            break
        placement[row] = cluster
        load[cluster] += graph.row_degree[row]
        count[cluster] += 1
        queues[cluster].append(row)
        have += 1

    expanded = np.zeros(graph.rows, dtype=bool)
    while any(queues):
        for cluster in range(n_clusters):
            if not queues[cluster]:
                continue
            row = queues[cluster].popleft()
            if placement[row] < 0:
                degree = graph.row_degree[row]
                if load[cluster] + degree <= share and count[cluster] < row_cap:
                    placement[row] = cluster
                    load[cluster] += degree
                    count[cluster] += 1
                else:
                    continue
            if placement[row] != cluster or expanded[row]:
                continue
            expanded[row] = True
            for n in graph.row_chain[row]:
                key = graph.key_of[n]
                if graph.key_degree[key] > expand_limit:
                    continue
                for m in graph.key_chain[key]:
                    other = graph.row_of[m]
                    if placement[other] < 0:
                        queues[cluster].append(other)

    for row in by_weight:
        if placement[row] >= 0:
            continue
        room = [c for c in range(n_clusters) if count[c] < row_cap]
        cluster = min(room, key=lambda c: (load[c], c))
        placement[row] = cluster
        load[cluster] += graph.row_degree[row]
        count[cluster] += 1
    return placement


# -----------------------------------------------------------------------------
# Refinement without a budget
# -----------------------------------------------------------------------------
def refine(graph, placement, n_clusters, row_cap, regs=RESET_REGS, pinned=None,
           homes=None):
    """Single-vertex moves of rows and keys until no move gains."""
    pinned = pinned or {}
    alpha, lambda_cut, lambda_bal = regs.weights
    edge_weight = alpha + lambda_cut
    placement = np.array(placement, dtype=np.int64)
    if homes is None:
        homes = majority_homes(graph, placement, n_clusters)
    homes = np.array(homes, dtype=np.int64)
    load = loads(graph, placement, n_clusters)
    count = np.bincount(placement, minlength=n_clusters)
    load_cap = regs.cap_ratio * graph.nnz / n_clusters
    row_keys = [graph.key_of[chain] for chain in graph.row_chain]
    key_rows = [graph.row_of[chain] for chain in graph.key_chain]
    moves = 0
    changed = True
    while changed:
        changed = False
        for row in range(graph.rows):
            if row in pinned:
                continue
            source = placement[row]
            degree = graph.row_degree[row]
            hist = np.bincount(homes[row_keys[row]], minlength=n_clusters)
            best_gain = 0.0
            best = -1
            for target in range(n_clusters):
                if target == source:
                    continue
                if load[target] + degree > load_cap or count[target] >= row_cap:
                    continue
                gain = (edge_weight * (hist[target] - hist[source])
                        - lambda_bal * 2 * degree * (load[target] - load[source] + degree))
                if gain > best_gain:
                    best_gain = gain
                    best = target
            if best >= 0:
                placement[row] = best
                load[source] -= degree
                load[best] += degree
                count[source] -= 1
                count[best] += 1
                moves += 1
                changed = True
        for key in range(graph.keys):
            hist = np.bincount(placement[key_rows[key]], minlength=n_clusters)
            source = homes[key]
            target = int(np.argmax(hist))
            if hist[target] > hist[source]:
                homes[key] = target
                moves += 1
                changed = True
    return placement, homes, moves


def partition(graph, n_clusters, row_cap, window_nnz, regs=RESET_REGS, pinned=None):
    placement = seed(graph, n_clusters, row_cap, window_nnz, pinned)
    seed_homes = majority_homes(graph, placement, n_clusters)
    seed_score = score(graph, placement, n_clusters, regs, seed_homes)
    placement, homes, moves = refine(graph, placement, n_clusters, row_cap, regs,
                                     pinned, seed_homes)
    return {
        "placement": placement,
        "homes": homes,
        "seed_score": seed_score,
        "score": score(graph, placement, n_clusters, regs, homes),
        "moves": moves,
    }


# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
def meets_objective(hw_score, model_score):
    """Hardware objective at least F_model - 0.1 x abs(F_model)."""
    return hw_score >= model_score - 0.1 * abs(model_score)


def balance(graph, placement, n_clusters):
    """Busiest over mean load, and whether the 1.15 target applies."""
    load = loads(graph, placement, n_clusters)
    mean = graph.nnz / n_clusters
    applies = bool(graph.row_degree.max() <= mean) if graph.rows else False
    ratio = float(load.max() / mean) if mean else 0.0
    return ratio, applies


def partition_job(windows, cfg, k, regs=RESET_REGS):
    """Model partition of every window, carried rows pinned."""
    results = []
    previous = {}
    row_cap = cfg.c_rows_cap(k)
    for window in windows:
        graph = Graph.of_window(window)
        pinned = {}
        for row, okey in enumerate(window.row_keys):
            if window.carried[row] and okey in previous:
                pinned[row] = previous[okey]
        result = partition(graph, cfg.n_clusters, row_cap, cfg.window_nnz, regs, pinned)
        ratio, applies = balance(graph, result["placement"], cfg.n_clusters)
        result["balance"] = ratio
        result["balance_applies"] = applies
        result["pinned"] = len(pinned)
        results.append(result)
        previous = {okey: int(result["placement"][row])
                    for row, okey in enumerate(window.row_keys)}
    return results
