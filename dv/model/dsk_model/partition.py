# =============================================================================
# partition.py : partition objective, seed and unbudgeted refinement
# =============================================================================

import argparse
import json
import sys
from dataclasses import dataclass

import numpy as np

NONE = -1
PASS_LIMIT = 10000


@dataclass(frozen=True)
class Regs:
    """Partition registers as written, unsigned 8.8 where fractional."""
    alpha: int = 0x0100
    lambda_cut: int = 0x0100
    lambda_bal: int = 0x0004
    cap: int = 0x0126
    move_cost: int = 0x0400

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
    placement = np.asarray(placement, dtype=np.int64)
    homes = np.zeros(graph.keys, dtype=np.int64)
    for key in range(graph.keys):
        hist = np.bincount(placement[graph.row_of[graph.key_chain[key]]],
                           minlength=n_clusters)
        homes[key] = int(np.argmax(hist))
    return homes


def loads(graph, placement, n_clusters):
    placement = np.asarray(placement, dtype=np.int64)
    return np.bincount(placement[graph.row_of], minlength=n_clusters).astype(np.int64)


def objective(graph, placement, n_clusters, regs=RESET_REGS, homes=None):
    """256 x N x F as an exact integer, each key at its best home by default."""
    placement = np.asarray(placement, dtype=np.int64)
    if homes is None:
        homes = majority_homes(graph, placement, n_clusters)
    homes = np.asarray(homes, dtype=np.int64)
    internal = int(np.sum(placement[graph.row_of] == homes[graph.key_of]))
    load = loads(graph, placement, n_clusters)
    squares = int(np.sum(load * load))
    w = graph.nnz
    return (n_clusters * (regs.alpha * internal - regs.lambda_cut * (w - internal))
            - regs.lambda_bal * (n_clusters * squares - w * w))


def objective_value(scaled, n_clusters):
    return scaled / (256.0 * n_clusters)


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
    balance_term = float(np.sum((load - mean) ** 2))
    return alpha * internal - lambda_cut * cut - lambda_bal * balance_term


def balance_delta(degree, load_source, load_target, regs=RESET_REGS):
    """Change of 256 x F's balance term when a row moves, without the mean."""
    return -regs.lambda_bal * 2 * degree * (load_target - load_source + degree)


# -----------------------------------------------------------------------------
# Placement state
# -----------------------------------------------------------------------------
class Placer:
    """dsk_part's placement of one window, every step run to completion."""

    def __init__(self, graph, n_clusters, window_nnz, c_rows_cap, carried, affinity,
                 previous_rows, regs=RESET_REGS):
        assert n_clusters & (n_clusters - 1) == 0
        self.graph = graph
        self.n = n_clusters
        self.nb = n_clusters.bit_length() - 1
        self.regs = regs
        self.c_rows_cap = c_rows_cap
        rows = graph.rows
        w = graph.nnz
        self.row_of = graph.row_of.tolist()
        self.key_of = graph.key_of.tolist()
        self.degree = graph.row_degree.tolist()
        self.key_degree = graph.key_degree.tolist()
        self.carried = [bool(x) for x in carried] if carried is not None else [False] * rows
        self.affinity = ([int(x) for x in affinity] if affinity is not None
                         else [NONE] * rows)
        for row in range(rows):
            if self.carried[row]:
                assert self.affinity[row] != NONE, "carried row %d has no cluster" % row

        # Per-window constants
        self.ew = regs.alpha + regs.lambda_cut
        self.share = (w + self.n - 1) >> self.nb
        self.capload = (regs.cap * w) >> (8 + self.nb)
        self.hub = window_nnz >> self.nb
        self.seeds = min(rows, self.n)
        previous = list(previous_rows) if previous_rows is not None else [0] * self.n
        self.room = [c_rows_cap - previous[i] for i in range(self.n)]

        self.place = [NONE] * rows
        self.home = [NONE] * graph.keys
        self.load = [0] * self.n
        self.count = [0] * self.n
        self.used = [0] * self.n
        self.queue = [[] for _ in range(self.n)]
        self.row_moves = 0
        self.key_moves = 0
        self.passes = 0

    def use(self, row, cluster):
        return 0 if self.carried[row] and cluster == self.affinity[row] else 1

    def fits(self, row, cluster):
        return self.used[cluster] + self.use(row, cluster) <= self.room[cluster]

    def put(self, row, cluster):
        self.place[row] = cluster
        self.load[cluster] += self.degree[row]
        self.count[cluster] += 1
        self.used[cluster] += self.use(row, cluster)
        self.queue[cluster].append(row)

    def take(self, row):
        cluster = self.place[row]
        self.load[cluster] -= self.degree[row]
        self.count[cluster] -= 1
        self.used[cluster] -= self.use(row, cluster)

    # -------------------------------------------------------------------------
    # Load: affinity rows and seed rows
    # -------------------------------------------------------------------------
    def load_rows(self):
        rows = self.graph.rows
        for row in range(rows):
            cluster = self.affinity[row]
            if self.carried[row]:
                self.put(row, cluster)
                continue
            if cluster != NONE and self.fits(row, cluster):
                self.put(row, cluster)
                continue
            for region in range(self.seeds):
                if (self.count[region] == 0 and (region * rows) >> self.nb <= row
                        and self.fits(row, region)):
                    self.put(row, region)
                    break

    def load_heaviest(self):
        """Load with the seed rows of the lane-parallel dsk_part: the
        min(rows, N_CLUSTERS) heaviest rows, carried rows included, the
        heaviest on the clusters with the least room left."""
        rows = self.graph.rows
        for row in range(rows):
            cluster = self.affinity[row]
            if self.carried[row] or (cluster != NONE and self.fits(row, cluster)):
                self.put(row, cluster)
        seeded = [False] * self.n
        order = sorted(range(rows), key=lambda r: (-self.degree[r], r))
        for row in order[:self.seeds]:
            if self.place[row] != NONE:
                seeded[self.place[row]] = True
                continue
            free = [j for j in range(self.n) if not seeded[j] and self.fits(row, j)]
            if free:
                cluster = min(free, key=lambda j: (self.room[j] - self.used[j], j))
                self.put(row, cluster)
                seeded[cluster] = True

    # -------------------------------------------------------------------------
    # BFS seed
    # -------------------------------------------------------------------------
    def has_turn(self, cluster, expanded):
        return (expanded[cluster] < len(self.queue[cluster])
                and self.load[cluster] < self.share
                and self.used[cluster] < self.room[cluster])

    def grow(self):
        graph = self.graph
        expanded = [0] * self.n
        pointer = 0
        while True:
            for step in range(self.n):
                cluster = (pointer + step) % self.n
                if self.has_turn(cluster, expanded):
                    break
            else:
                return
            row = self.queue[cluster][expanded[cluster]]
            expanded[cluster] += 1
            for n in graph.row_chain[row]:
                key = self.key_of[n]
                if self.home[key] != NONE or self.key_degree[key] > self.hub:
                    continue
                self.home[key] = cluster
                for m in graph.key_chain[key]:
                    other = self.row_of[m]
                    if (self.place[other] == NONE
                            and self.load[cluster] + self.degree[other] <= self.share
                            and self.fits(other, cluster)):
                        self.put(other, cluster)
            pointer = (cluster + 1) % self.n

    # -------------------------------------------------------------------------
    # Leftover rows
    # -------------------------------------------------------------------------
    def leftover(self):
        for row in range(self.graph.rows):
            if self.place[row] != NONE:
                continue
            degree = self.degree[row]
            sets = (
                [j for j in range(self.n)
                 if self.fits(row, j) and self.load[j] + degree <= self.capload],
                [j for j in range(self.n) if self.fits(row, j)],
                [j for j in range(self.n) if self.count[j] < self.c_rows_cap],
            )
            choice = next((s for s in sets if s), None)
            if choice is None:
                raise RuntimeError("row %d has no cluster with accumulator room" % row)
            self.put(row, min(choice, key=lambda j: (self.load[j], j)))

    # -------------------------------------------------------------------------
    # Refinement without a budget
    # -------------------------------------------------------------------------
    def move_row(self, row):
        graph = self.graph
        source = self.place[row]
        degree = self.degree[row]
        hist = [0] * self.n
        for n in graph.row_chain[row]:
            home = self.home[self.key_of[n]]
            if home != NONE:
                hist[home] += 1
        affinity = self.affinity[row]
        best = NONE
        best_eff = 0
        for target in range(self.n):
            if target == source or not self.fits(row, target):
                continue
            if self.load[target] + degree > self.capload:
                continue
            gain = (self.ew * (hist[target] - hist[source])
                    + balance_delta(degree, self.load[source], self.load[target], self.regs))
            if affinity != NONE:
                gain -= self.regs.move_cost * (int(target != affinity)
                                               - int(source != affinity))
            if best == NONE or gain > best_eff:
                best = target
                best_eff = gain
        if best == NONE or best_eff <= 0:
            return False
        self.take(row)
        self.place[row] = best
        self.load[best] += degree
        self.count[best] += 1
        self.used[best] += self.use(row, best)
        self.row_moves += 1
        return True

    def move_key(self, key):
        hist = [0] * self.n
        for m in self.graph.key_chain[key]:
            hist[self.place[self.row_of[m]]] += 1
        target = max(range(self.n), key=lambda j: (hist[j], -j))
        source = self.home[key]
        current = hist[source] if source != NONE else 0
        if self.ew * (hist[target] - current) > 0:
            self.home[key] = target
            self.key_moves += 1
            return True
        return False

    def refine(self):
        while True:
            self.passes += 1
            if self.passes > PASS_LIMIT:
                raise RuntimeError("refinement did not converge")
            moved = False
            for row in range(self.graph.rows):
                moved |= self.move_row(row)
            for key in range(self.graph.keys):
                moved |= self.move_key(key)
            if not moved:
                return

    # -------------------------------------------------------------------------
    # Lists
    # -------------------------------------------------------------------------
    def lists(self):
        kept = [[] for _ in range(self.n)]
        others = [[] for _ in range(self.n)]
        leaving = [[] for _ in range(self.n)]
        for row in range(self.graph.rows):
            cluster = self.place[row]
            affinity = self.affinity[row]
            if affinity != NONE and cluster == affinity:
                kept[cluster].append(row)
            else:
                others[cluster].append(row)
            if affinity != NONE and cluster != affinity:
                leaving[affinity].append(row)
        return ([kept[i] + others[i] for i in range(self.n)],
                [len(kept[i]) for i in range(self.n)], leaving)


def place_window(row_of, key_of, rows=None, keys=None, carried=None, affinity=None,
                 previous_rows=None, n_clusters=8, window_nnz=2048, c_rows_cap=64,
                 regs=RESET_REGS, graph=None, seed="position"):
    """Model placement of one window and its objective.

    row_of and key_of give each nonzero's row id and key id in stream order.
    carried and affinity are per row (affinity -1 for none), previous_rows
    the previous window's row count per cluster (P_i). seed "position"
    takes one seed row per region at its position in row order, "heaviest"
    the heaviest rows on the clusters with the least room
    (Placer.load_heaviest).
    """
    if graph is None:
        if rows is None:
            rows = int(max(row_of)) + 1 if len(row_of) else 0
        if keys is None:
            keys = int(max(key_of)) + 1 if len(key_of) else 0
        graph = Graph(row_of, key_of, rows, keys)
    placer = Placer(graph, n_clusters, window_nnz, c_rows_cap, carried, affinity,
                    previous_rows, regs)
    if seed == "heaviest":
        placer.load_heaviest()
    else:
        placer.load_rows()
    placer.grow()
    placer.leftover()
    seed = list(placer.place)
    placer.refine()
    placement = np.asarray(placer.place, dtype=np.int64)
    scaled = objective(graph, placement, n_clusters, regs) if graph.nnz else 0
    seed_scaled = objective(graph, seed, n_clusters, regs) if graph.nnz else 0
    row_lists, carried_counts, leaving = placer.lists()
    ratio, applies = balance(graph, placement, n_clusters)
    return {
        "placement": placement,
        "homes": np.asarray(placer.home, dtype=np.int64),
        "seed_placement": np.asarray(seed, dtype=np.int64),
        "objective": scaled,
        "score": objective_value(scaled, n_clusters),
        "seed_objective": seed_scaled,
        "seed_score": objective_value(seed_scaled, n_clusters),
        "row_moves": placer.row_moves,
        "key_moves": placer.key_moves,
        "moves": placer.row_moves + placer.key_moves,
        "passes": placer.passes,
        "row_lists": row_lists,
        "carried_counts": carried_counts,
        "leaving_lists": leaving,
        "loads": list(placer.load),
        "rows_per_cluster": list(placer.count),
        "balance": ratio,
        "balance_applies": applies,
    }


# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
def meets_objective(hw_score, model_score):
    """Hardware objective at least F_model - 0.1 x abs(F_model)."""
    return 10 * hw_score >= 10 * model_score - abs(model_score)


def balance(graph, placement, n_clusters):
    """Busiest over mean load, and whether the 1.15 target applies."""
    load = loads(graph, placement, n_clusters)
    mean = graph.nnz / n_clusters
    applies = bool(graph.row_degree.max() <= mean) if graph.rows else False
    ratio = float(load.max() / mean) if mean else 0.0
    return ratio, applies


# -----------------------------------------------------------------------------
# Whole job
# -----------------------------------------------------------------------------
def partition_job(windows, cfg, k, regs=RESET_REGS, residency=None):
    """Model partition of every window of a job.

    Carried rows take the cluster of the previous window's placement. Other
    rows take the cluster of the residency model (the resident-row directory
    after the previous window was scheduled) as their affinity.
    """
    from . import traffic

    if residency is None:
        residency = traffic.RowResidency(cfg, k)
    results = []
    previous = {}
    previous_rows = [0] * cfg.n_clusters
    row_cap = cfg.c_rows_cap(k)
    for window in windows:
        graph = Graph.of_window(window)
        carried = []
        affinity = []
        for okey in window.row_keys:
            if okey in previous:
                carried.append(True)
                affinity.append(previous[okey])
            else:
                carried.append(False)
                affinity.append(residency.cluster_of(okey))
        result = place_window(None, None, carried=carried, affinity=affinity,
                              previous_rows=previous_rows, n_clusters=cfg.n_clusters,
                              window_nnz=cfg.window_nnz, c_rows_cap=row_cap, regs=regs,
                              graph=graph)
        result["carried"] = sum(carried)
        result["affine"] = sum(1 for c, a in zip(carried, affinity) if not c and a != NONE)
        residency.schedule(window, result["placement"])
        results.append(result)
        previous = {okey: int(result["placement"][row])
                    for row, okey in enumerate(window.row_keys)}
        previous_rows = result["rows_per_cluster"]
    return results


# -----------------------------------------------------------------------------
# Command line: one window per JSON line in, one result per line out
# -----------------------------------------------------------------------------
def main(argv=None):
    parser = argparse.ArgumentParser(description="Model placement of dsk_part windows.")
    parser.add_argument("input", help="JSON lines: row_of, key_of, carried, affinity, "
                        "previous_rows, n_clusters, window_nnz, c_rows_cap, regs")
    parser.add_argument("output")
    args = parser.parse_args(argv)
    with open(args.input) as source, open(args.output, "w") as sink:
        for line in source:
            if not line.strip():
                continue
            spec = json.loads(line)
            regs = Regs(**spec.get("regs", {}))
            result = place_window(spec["row_of"], spec["key_of"], spec.get("rows"),
                                  spec.get("keys"), spec.get("carried"),
                                  spec.get("affinity"), spec.get("previous_rows"),
                                  spec.get("n_clusters", 8), spec.get("window_nnz", 2048),
                                  spec.get("c_rows_cap", 64), regs)
            out = {name: (value.tolist() if isinstance(value, np.ndarray) else value)
                   for name, value in result.items()}
            sink.write(json.dumps(out) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
