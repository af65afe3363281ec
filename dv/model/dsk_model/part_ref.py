# =============================================================================
# part_ref.py : reference of the dsk_part lane passes
# =============================================================================
"""Placement of one window by the passes and batch rule of the dsk_part
specification (row load, seed rows, seed levels, leftover, refinement
rounds), run for the seed levels and refinement passes that the unit
reports, or without a stop other than no gain when none are given."""

PHASE_STATS = ("build_cycles", "scatter_cycles", "seed_cycles", "left_cycles",
               "refine_cycles", "out_cycles")
EDGE_PASS_STATS = ("seed_levels", "refine_passes")

STOP_BUDGET = 1
STOP_CONVERGED = 2
STOP_DEADLINE = 3
STOP_HANDOVER = 4
STOP_YIELD = 5
STOP_FLUSH = 6

GAIN_LAG = 6
PASS_EXTRA = 10
SLACK_MAX = (1 << 13) - 1
UNBOUNDED = 1 << 30


class StopMismatch(Exception):
    pass


class ObjectiveFell(Exception):
    pass


class Passes:
    """State of one window: p(r), h(c), L, n, U per cluster."""

    def __init__(self, graph, ctx, n, window_nnz, change=None):
        self.n = n
        self.change = change or {}
        nb = n.bit_length() - 1
        regs = ctx["regs"]
        self.rows = graph.rows
        self.keys = graph.keys
        self.w = graph.nnz
        self.row_of = graph.row_of.tolist()
        self.key_of = graph.key_of.tolist()
        self.degree = graph.row_degree.tolist()
        self.key_degree = graph.key_degree.tolist()
        self.carried = list(ctx["carried"])
        self.affinity = list(ctx["affinity"])
        self.c_rows_cap = ctx["c_rows_cap"]

        # per-window constants
        self.regs = regs
        self.ew = regs["alpha"] + regs["lambda_cut"]
        self.lb = regs["lambda_bal"]
        self.mc = regs["move_cost"]
        self.budget = regs["budget"]
        self.share = (self.w + n - 1) >> nb
        self.capload = (regs["cap"] * self.w) >> (8 + nb)
        self.hub = self.change.get("hub", window_nnz >> nb)
        self.lag = self.change.get("lag", GAIN_LAG)
        self.seeds = min(self.rows, n)
        self.room = [self.c_rows_cap - ctx["previous_rows"][j] for j in range(n)]
        self.groups = -(-self.w // n)
        self.pass_cycles = self.groups + PASS_EXTRA
        # a pass whose last word of vertices is partly filled takes a cycle more
        self.key_pass_cycles = self.pass_cycles + int(self.keys % n != 0)
        self.row_pass_cycles = self.pass_cycles + int(self.rows % n != 0)

        # runs: keys of each row in arrival order, rows ascending, and the
        # rows of each key likewise
        self.row_keys = [[] for _ in range(self.rows)]
        self.key_rows = [[] for _ in range(self.keys)]
        for r, c in zip(self.row_of, self.key_of):
            self.row_keys[r].append(c)
            self.key_rows[c].append(r)
        self.row_batches = self.batches(self.degree)

        self.place = [None] * self.rows
        self.home = [None] * self.keys
        self.load = [0] * n
        self.count = [0] * n
        self.used = [0] * n
        self.row_moves = 0
        self.key_moves = 0
        self.candidates = 0
        self.refused = 0
        self.round_gain = 0

    def batches(self, degrees):
        """Vertices by the edge group that holds their last run entry."""
        result = [[] for _ in range(self.groups)]
        start = 0
        for vertex, degree in enumerate(degrees):
            start += degree
            result[(start - 1) // self.n].append(vertex)
        return result

    def use(self, r, j):
        return 0 if self.carried[r] and self.affinity[r] == j else 1

    def put(self, r, j):
        self.place[r] = j
        self.load[j] += self.degree[r]
        self.count[j] += 1
        self.used[j] += self.use(r, j)

    def take(self, r):
        i = self.place[r]
        self.load[i] -= self.degree[r]
        self.count[i] -= 1
        self.used[i] -= self.use(r, i)
        self.place[r] = None

    # -------------------------------------------------------------------------
    # Row load and seed rows
    # -------------------------------------------------------------------------
    def row_load(self):
        """Carried rows on their cluster; a directory hit on its cluster
        while the hits of its group so far fit the room left after the
        earlier groups."""
        for base in range(0, self.rows, self.n):
            used = list(self.used)
            hits = [0] * self.n
            for r in range(base, min(base + self.n, self.rows)):
                a = self.affinity[r]
                if self.carried[r]:
                    self.put(r, a)
                elif a is not None and a >= 0:
                    hits[a] += 1
                    if used[a] + hits[a] <= self.room[a]:
                        self.put(r, a)
        order = sorted(range(self.rows), key=lambda r: (-self.degree[r], r))
        self.top = order[:self.seeds]

    def seed_rows(self):
        """Heaviest rows first, each on the unseeded cluster with the least
        room left where it fits. A row that the load placed leaves its
        cluster for that target only when the target has less room left,
        stays within SHARE with the row, and 2 x LB x D x D exceeds
        PART_MOVE_COST; otherwise it stays and marks its own cluster
        seeded."""
        seeded = [False] * self.n
        for r in self.top:
            a = self.place[r]
            best = None
            for j in range(self.n):
                if seeded[j]:
                    continue
                if j != a and self.used[j] + self.use(r, j) > self.room[j]:
                    continue
                left = self.room[j] - self.used[j]
                if best is None or left < best[0]:
                    best = (left, j)
            if a is not None:
                d = self.degree[r]
                move = (not self.change.get("carried_stay") and best is not None and best[1] != a
                        and best[0] < self.room[a] - self.used[a]
                        and self.load[best[1]] + d <= self.share
                        and 2 * self.lb * d * d > self.mc)
                if move:
                    self.take(r)
                    self.put(r, best[1])
                    seeded[best[1]] = True
                else:
                    seeded[a] = True
                continue
            if best is not None:
                self.put(r, best[1])
                seeded[best[1]] = True

    # -------------------------------------------------------------------------
    # Passes over edges
    # -------------------------------------------------------------------------
    def key_pass(self, seed):
        """A seed key pass homes a key that has no home, or whose home is
        closed, on the open cluster with the largest G_j x (SHARE - L_j),
        where G_j counts its rows on j, when that cluster holds one of them.
        A cluster is open while L_j < SHARE and U_j < ROOM_j, as at the start
        of the pass."""
        moves = 0
        new_homes = list(self.home)
        open_cluster = [self.load[j] < self.share and self.used[j] < self.room[j]
                        for j in range(self.n)]
        if self.change.get("seed_homes_once"):
            open_cluster = [False] * self.n
        for c in range(self.keys):
            if seed:
                home = self.home[c]
                if self.change.get("seed_homes_once") and home is not None:
                    continue
                if (home is not None and open_cluster[home]) or self.key_degree[c] > self.hub:
                    continue
            hist = [0] * self.n
            for r in self.key_rows[c]:
                if self.place[r] is not None:
                    hist[self.place[r]] += 1
            if seed:
                targets = [j for j in range(self.n)
                           if open_cluster[j] or self.change.get("seed_homes_once")]
                if targets:
                    if self.change.get("seed_most_rows") or self.change.get("seed_homes_once"):
                        j = max(targets, key=lambda x: (hist[x], -x))
                    else:
                        j = max(targets, key=lambda x: (hist[x] * (self.share - self.load[x]), -x))
                    if hist[j] > 0:
                        new_homes[c] = j
                continue
            j = max(range(self.n), key=lambda x: (hist[x], -x))
            current = hist[self.home[c]] if self.home[c] is not None else 0
            if self.ew * (hist[j] - current) > 0:
                new_homes[c] = j
                moves += 1
                self.round_gain += self.ew * (hist[j] - current)
        self.home = new_homes
        return moves

    def row_hist(self, r):
        hist = [0] * self.n
        for c in self.row_keys[r]:
            if self.home[c] is not None:
                hist[self.home[c]] += 1
        return hist

    def seed_target(self, r, lag_load, lag_used):
        hist = self.row_hist(r)
        best = None
        for j in range(self.n):
            if hist[j] <= 0:
                continue
            if lag_used[j] + self.use(r, j) > self.room[j]:
                continue
            if lag_load[j] + self.degree[r] > self.share:
                continue
            if self.change.get("seed_row_weight"):
                better = best is None or (hist[j] * (self.share - lag_load[j])
                                          > hist[best] * (self.share - lag_load[best]))
            else:
                better = best is None or hist[j] > hist[best]
            if better:
                best = j
        return best

    def move_gain(self, r, j, load):
        """eff of moving row r to j against the given loads, 256 x F less
        PART_MOVE_COST per row off its affinity."""
        hist = self.row_hist(r)
        i = self.place[r]
        d = self.degree[r]
        a = self.affinity[r]
        gain = (self.ew * (hist[j] - hist[i])
                - 2 * self.lb * d * (load[j] - load[i] + d))
        if a is not None and a >= 0:
            gain -= self.mc * (int(j != a) - int(i != a))
        return gain

    def check_gain(self, r, j):
        """Every committed move gains against the loads left by the moves
        committed before it."""
        gain = self.move_gain(r, j, self.load)
        if gain <= 0:
            raise ObjectiveFell("row %d to cluster %d gains %d against loads %s"
                                % (r, j, gain, self.load))
        self.round_gain += gain

    def potential(self):
        """N x (256 x F less PART_MOVE_COST per row off its affinity), with
        the keys at their present homes; a key without a home counts as cut."""
        internal = 0
        for r, keys in enumerate(self.row_keys):
            p = self.place[r]
            internal += sum(1 for c in keys if self.home[c] is not None and self.home[c] == p)
        alpha = self.regs["alpha"]
        cut = self.w - internal
        squares = sum(x * x for x in self.load)
        off = sum(1 for r in range(self.rows) if self.affinity[r] is not None
                  and self.affinity[r] >= 0 and self.place[r] != self.affinity[r])
        return (self.n * (alpha * internal - (self.ew - alpha) * cut - self.mc * off)
                - self.lb * (self.n * squares - self.w * self.w))

    def refine_target(self, r, lag_load, lag_used):
        choice = self.refine_choice(r, lag_load, lag_used)
        return None if choice is None else choice[0]

    def lead_slack(self, r, eff):
        """Largest rise of the lead L_j - L_i + D over the lagged lead that
        the lagged gain eff still pays for: (eff - 1) >> s, where 2^s is the
        least power of two at or above 2 x LB x D."""
        lbd = self.lb * self.degree[r]
        shift = (2 * lbd - 1).bit_length() if lbd else 0
        if self.change.get("no_slack"):
            return 0
        return min((eff - 1) >> shift, SLACK_MAX)

    def refine_choice(self, r, lag_load, lag_used):
        hist = self.row_hist(r)
        i = self.place[r]
        d = self.degree[r]
        a = self.affinity[r]
        best = None
        best_eff = 0
        for j in range(self.n):
            if j == i:
                continue
            if lag_used[j] + self.use(r, j) > self.room[j]:
                continue
            if lag_load[j] + d > self.capload:
                continue
            gain = (self.ew * (hist[j] - hist[i])
                    - 2 * self.lb * d * (lag_load[j] - lag_load[i] + d))
            if a is not None and a >= 0:
                gain -= self.mc * (int(j != a) - int(i != a))
            if best is None or gain > best_eff:
                best = j
                best_eff = gain
        if best is None or best_eff <= 0:
            return None
        return best, best_eff

    def row_pass(self, seed):
        if self.change.get("sequential") and not seed:
            return self.row_pass_sequential()
        limit = self.share if seed else self.capload
        start = (list(self.load), list(self.used))
        snapshots = []
        placed = 0
        for g in range(self.groups):
            lag_load, lag_used = snapshots[g - self.lag] if g >= self.lag else start
            candidates = []
            for r in self.row_batches[g]:
                slack = 0
                if seed:
                    if self.place[r] is not None:
                        continue
                    j = self.seed_target(r, lag_load, lag_used)
                else:
                    choice = self.refine_choice(r, lag_load, lag_used)
                    j = None
                    if choice is not None:
                        j = choice[0]
                        slack = self.lead_slack(r, choice[1])
                if j is not None:
                    candidates.append((r, j, slack))

            # batch rule against the exact state after batch g - 1. In
            # refinement the target's lead over the source, with every earlier
            # candidate of the batch into the target and out of the source
            # counted as accepted, may exceed the lagged lead by no more than
            # the lagged gain pays for.
            add_load = [0] * self.n
            add_used = [0] * self.n
            leave_load = [0] * self.n
            accepted = []
            for r, j, slack in candidates:
                d = self.degree[r]
                i = self.place[r]
                add_load[j] += d
                add_used[j] += self.use(r, j)
                total = self.load[j] + add_load[j]
                ok = total <= limit and self.used[j] + add_used[j] <= self.room[j]
                if not seed:
                    left = self.load[i] - leave_load[i]
                    lead_ok = total - left <= lag_load[j] - lag_load[i] + d + slack
                    self.candidates += 1
                    self.refused += ok and not lead_ok
                    ok = ok and lead_ok
                    leave_load[i] += d
                if ok:
                    accepted.append((r, j))
            for r, j in accepted:
                if not seed:
                    self.check_gain(r, j)
                if self.place[r] is not None:
                    self.take(r)
                self.put(r, j)
            placed += len(accepted)
            snapshots.append((list(self.load), list(self.used)))
        return placed

    def row_pass_sequential(self):
        """Diagnosis only: single-row moves in row order against the exact
        loads, as the model refines."""
        moves = 0
        for r in range(self.rows):
            j = self.refine_target(r, self.load, self.used)
            if j is not None:
                self.check_gain(r, j)
                self.take(r)
                self.put(r, j)
                moves += 1
        return moves

    # -------------------------------------------------------------------------
    # Leftover
    # -------------------------------------------------------------------------
    def leftover(self):
        for base in range(0, self.rows, self.n):
            waiting = [r for r in range(base, min(base + self.n, self.rows))
                       if self.place[r] is None]
            while waiting:
                eligible = [j for j in range(self.n)
                            if self.used[j] < self.room[j] and self.load[j] < self.share]
                if not eligible:
                    eligible = [j for j in range(self.n) if self.used[j] < self.room[j]]
                if not eligible:
                    eligible = [j for j in range(self.n) if self.count[j] < self.c_rows_cap]
                if not eligible:
                    raise StopMismatch("row %d has no cluster with accumulator room"
                                       % waiting[0])
                eligible.sort(key=lambda j: (self.load[j], j))
                for r, j in zip(waiting, eligible):
                    self.put(r, j)
                waiting = waiting[len(eligible):]


def place(graph, ctx, n, window_nnz, stats=None, max_passes=None, budget=False, trace=None,
          max_levels=None, snapshots=None, change=None, start=None):
    """Placement after the reported seed levels and refinement passes.

    With stats None the window is run as the last of its job: the seed
    runs until it ends by itself or after max_levels levels, and
    refinement until a round without a move, or PART_BUDGET with budget
    set, or max_passes passes. A snapshots list receives the placement
    after the leftover pass and after every refinement pass.

    change and start serve the diagnosis of the unit's algorithm against
    the model, and the unit follows neither. change replaces one rule:
    no_slack (the lead of a refinement move may not exceed its lagged lead),
    seed_most_rows (a seed key pass homes a key on the open cluster with the
    most of its rows, not weighted by the load left to SHARE),
    seed_row_weight (a seed row pass places a row on the cluster with the
    largest H_j x (SHARE - L'_j), not the largest H_j),
    seed_homes_once (a seed key pass homes only keys without a home, on any
    cluster), carried_stay (no seed row leaves its cluster), hub (the
    largest key degree a seed level expands), lag (batches of lag in the
    row-pass gains), sequential (row passes of single moves against the
    exact loads) and rows_first (each round's row pass before its key
    pass). start gives a seed placement and homes to refine from.
    """
    change = change or {}
    state = Passes(graph, ctx, n, window_nnz, change)
    if stats is not None:
        for name in EDGE_PASS_STATS + ("stop",):
            if name not in stats:
                raise StopMismatch("status field %s missing" % name)
    if start is None:
        state.row_load()
        state.seed_rows()
    else:
        for r, cluster in enumerate(start[0]):
            state.put(r, cluster)
        state.home = list(start[1])

    # seed levels: the first always runs, later ones until a row pass
    # places no row or every row is placed
    levels = stats["seed_levels"] if stats is not None else UNBOUNDED
    if max_levels is not None:
        levels = max_levels
    if stats is not None and levels < 1:
        raise StopMismatch("seed_levels %d, the first level always runs" % levels)
    run = 0
    natural_end = False
    while run < levels and start is None:
        if run > 0 and natural_end:
            raise StopMismatch("seed level %d ran after the seed had ended" % (run + 1))
        state.key_pass(seed=True)
        placed = state.row_pass(seed=True)
        run += 1
        natural_end = placed == 0 or all(p is not None for p in state.place)
        if stats is None and natural_end:
            break
    leftover_rows = sum(1 for cluster in state.place if cluster is None)
    state.leftover()
    seed_place = list(state.place)
    if snapshots is not None:
        snapshots.append(list(state.place))

    # refinement: rounds of a key pass and a row pass, stops at pass ends
    passes = stats["refine_passes"] if stats is not None else UNBOUNDED
    if max_passes is not None:
        passes = max_passes
    budget = state.budget if stats is not None or budget else UNBOUNDED
    spent = 0
    round_moves = 0
    done = 0
    stop = None
    while True:
        budget_stop = spent >= budget
        gain_stop = done > 0 and done % 2 == 0 and round_moves == 0
        if budget_stop or gain_stop:
            stop = STOP_BUDGET if budget_stop else STOP_CONVERGED
            if stats is not None and done < passes:
                raise StopMismatch("refinement ran %d passes where the %s stop holds after %d"
                                   % (passes, "budget" if budget_stop else "no-gain", done))
            break
        if done >= passes:
            break
        before = state.potential()
        state.round_gain = 0
        key_turn = (done % 2 == 0) != bool(change.get("rows_first"))
        if done % 2 == 0:
            round_moves = 0
        if key_turn:
            moves = state.key_pass(seed=False)
            state.key_moves += moves
            spent += state.key_pass_cycles
        else:
            moves = state.row_pass(seed=False)
            state.row_moves += moves
            spent += state.row_pass_cycles
        after = state.potential()
        if after - before != state.n * state.round_gain or (moves and after <= before):
            raise ObjectiveFell("refinement pass %d: objective %d to %d, moves gained %d"
                                % (done + 1, before, after, state.n * state.round_gain))
        round_moves += moves
        done += 1
        if trace is not None:
            trace.append(moves)
        if snapshots is not None:
            snapshots.append(list(state.place))
        if stats is None and done > 20000:
            raise StopMismatch("unbudgeted refinement did not converge in 20,000 passes")

    if stats is not None and max_passes is None:
        reported = stats["stop"]
        if stop is not None and reported != stop:
            raise StopMismatch("stop code %d, reference %d after %d passes" % (
                reported, stop, done))
        if stop is None:
            if reported not in (STOP_DEADLINE, STOP_HANDOVER, STOP_YIELD):
                raise StopMismatch("stop code %d after %d passes, where neither budget nor "
                                   "no gain holds" % (reported, done))
            if done < 2:
                raise StopMismatch("stop code %d before the first round ended" % reported)
            if ctx.get("last") and reported != STOP_YIELD:
                raise StopMismatch("last window of the job stopped by code %d" % reported)
    result_stats = {
        "row_moves": state.row_moves,
        "key_moves": state.key_moves,
        "candidates": state.candidates,
        "refused": state.refused,
        "edges": state.w * (2 * run + done),
    }
    if stats is not None:
        result_stats["seed_levels"] = run
        result_stats["refine_passes"] = done
    return {"placement": list(state.place), "seed_placement": seed_place,
            "stats": result_stats, "stop": stop, "levels": run, "passes": done,
            "leftover_rows": leftover_rows}
