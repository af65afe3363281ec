#!/usr/bin/env python3
# =============================================================================
# selftest.py : self-test of the reference model and checker
# =============================================================================

import argparse
import io
import json
import math
import os
import shutil
import struct
import sys

import ml_dtypes
import numpy as np

from dsk_model import cases, checker, formats as fm, job as jb, partition as pm
from dsk_model import traffic as tr, window as wm
from dsk_model.memory import Memory
from dsk_model.synth import synthesize

RESULTS = []
WORK = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "build", "model",
                    "selftest")


def check(group, condition, text):
    RESULTS.append((group, bool(condition), text))
    if not condition:
        print("FAIL %s: %s" % (group, text))


# -----------------------------------------------------------------------------
# Formats against a bit-field decoder and ml-dtypes
# -----------------------------------------------------------------------------
FIELDS = {
    # format: exponent bits, mantissa bits, bias, has infinity
    fm.FMT_FP32: (8, 23, 127, True),
    fm.FMT_BF16: (8, 7, 127, True),
    fm.FMT_FP16: (5, 10, 15, True),
    fm.FMT_E4M3: (4, 3, 7, False),
    fm.FMT_E5M2: (5, 2, 15, True),
}


def field_decode(bits, code):
    ebits, mbits, bias, has_inf = FIELDS[code]
    sign = -1.0 if bits >> (ebits + mbits) & 1 else 1.0
    exponent = bits >> mbits & ((1 << ebits) - 1)
    mantissa = bits & ((1 << mbits) - 1)
    top = (1 << ebits) - 1
    if has_inf and exponent == top:
        return sign * math.inf if mantissa == 0 else math.nan
    if not has_inf and exponent == top and mantissa == (1 << mbits) - 1:
        return math.nan
    if exponent == 0:
        return sign * math.ldexp(mantissa, 1 - bias - mbits)
    return sign * math.ldexp(mantissa + (1 << mbits), exponent - bias - mbits)


def test_formats():
    rng = np.random.default_rng(1)
    for code in (fm.FMT_BF16, fm.FMT_FP16, fm.FMT_E4M3, fm.FMT_E5M2, fm.FMT_FP32):
        fmt = fm.FORMATS[code]
        width = 8 * fmt.nbytes
        if width <= 16:
            bits = np.arange(1 << width, dtype=np.uint64).astype(fmt.bits_dtype)
        else:
            bits = np.concatenate([rng.integers(0, 1 << 32, 200000, dtype=np.uint64),
                                   np.array([0, 1, 0x7F800000, 0xFF800000, 0x7FC00000,
                                             0x00800000, 0x7F7FFFFF, 0x80000001],
                                            dtype=np.uint64)]).astype(np.uint32)
        model = fm.decode(bits, code)
        fields = np.array([field_decode(int(b), code) for b in bits])
        nan = np.isnan(fields)
        check("formats", np.array_equal(np.isnan(model), nan), "%s NaN codes" % fmt.name)
        check("formats", np.array_equal(model[~nan], fields[~nan]), "%s decode" % fmt.name)
        again = fm.encode(model, code)
        check("formats", np.array_equal(again[~nan], bits[~nan]), "%s round trip" % fmt.name)
        raw = fm.to_bytes(bits, code)
        check("formats", np.array_equal(fm.from_bytes(raw, code), bits), "%s bytes" % fmt.name)
    check("formats", fm.FORMATS[fm.FMT_E4M3].dtype is ml_dtypes.float8_e4m3fn,
          "E4M3 is float8_e4m3fn")
    bits = np.arange(256, dtype=np.uint8)
    check("formats", np.array_equal(fm.decode(bits, fm.FMT_INT8),
                                    np.where(bits >= 128, bits.astype(int) - 256, bits)),
          "int8 decode")
    check("formats", np.array_equal(fm.wrap_int32([2 ** 31, -2 ** 31 - 1, 5]),
                                    [-2 ** 31, 2 ** 31 - 1, 5]), "int32 wrap")
    # Rounding to nearest even on encode
    check("formats", fm.encode([1.0 + 2.0 ** -8], fm.FMT_BF16)[0] == 0x3F80,
          "bf16 tie to even")
    check("formats", fm.encode([1.0 + 3 * 2.0 ** -8], fm.FMT_BF16)[0] == 0x3F82,
          "bf16 tie up to even")


# -----------------------------------------------------------------------------
# Keys against numpy.ravel_multi_index
# -----------------------------------------------------------------------------
def test_keys():
    rng = np.random.default_rng(2)
    for trial in range(300):
        order = int(rng.integers(2, 7))
        size = int(rng.integers(1, min(3, order) + 1))
        cmodes = sorted(rng.choice(order, size, replace=False).tolist())
        cmask = sum(1 << m for m in cmodes)
        extents = [int(rng.integers(1, 1 << int(rng.integers(1, 16)))) for _ in range(order)]
        idx = np.stack([rng.integers(0, e, 50) for e in extents], 1)
        job = jb.Job(order, cmask, extents, 4, "fp32", idx, np.ones(50))
        fmodes = [m for m in range(order) if m not in cmodes]
        ref_c = np.ravel_multi_index(tuple(idx[:, m] for m in cmodes), [extents[m] for m in cmodes])
        if fmodes:
            ref_f = np.ravel_multi_index(tuple(idx[:, m] for m in fmodes),
                                         [extents[m] for m in fmodes])
        else:
            ref_f = np.zeros(50, dtype=np.int64)
        ok = np.array_equal(job.ckeys().astype(np.int64), ref_c) and \
            np.array_equal(job.okeys().astype(np.int64), ref_f)
        if not ok:
            check("keys", False, "trial %d order %d cmask %x" % (trial, order, cmask))
            return
    check("keys", True, "300 random jobs match ravel_multi_index")
    idx = np.array([[0xFFFFFFFE, 0xFFFF0000, 2]], dtype=np.uint64)
    job = jb.Job(3, 0b011, [0xFFFFFFFF, 0xFFFF0001, 3], 4, "fp32", idx, [1.0])
    want = 0xFFFFFFFE * 0xFFFF0001 + 0xFFFF0000
    check("keys", int(job.ckeys()[0]) == want, "48-bit contraction key")


# -----------------------------------------------------------------------------
# Descriptor layout and checks
# -----------------------------------------------------------------------------
def test_descriptor():
    rng = np.random.default_rng(3)
    idx = np.zeros((5, 4), dtype=np.uint64)
    job = jb.Job(4, 0b0110, [3, 4, 5, 6], 20, "bf16", idx, np.ones(5))
    job.idx_base = [0x1000, 0x2000, 0x3000, 0x4000, 0, 0]
    job.val_base, job.b_base, job.b_stride = 0x5000, 0x10000, 64
    job.c_base, job.c_stride = 0x80000, 128
    raw = job.descriptor(rng)
    check("descriptor", len(raw) == 128, "128 bytes")
    order, fmt, cmask = raw[0], raw[1], raw[2]
    k, = struct.unpack_from("<H", raw, 4)
    nnz, status = struct.unpack_from("<II", raw, 8)
    extents = struct.unpack_from("<6I", raw, 0x10)
    val, b_base, b_stride, c_base, c_stride = struct.unpack_from("<5Q", raw, 0x28)
    idx_base = struct.unpack_from("<6Q", raw, 0x50)
    check("descriptor", (order, fmt, cmask, k, nnz) == (4, 1, 6, 20, 5), "header fields")
    check("descriptor", status == jb.STATUS_MARKER, "status word initial value")
    check("descriptor", extents[:4] == (3, 4, 5, 6), "extents")
    check("descriptor", (val, b_base, b_stride, c_base, c_stride)
          == (0x5000, 0x10000, 64, 0x80000, 128), "bases and strides")
    check("descriptor", idx_base[:4] == (0x1000, 0x2000, 0x3000, 0x4000), "index bases")
    check("descriptor", jb.check_descriptor(job.fields()) == jb.DESC_OK, "good descriptor passes")
    for field, detail in cases.DESC_ERRORS.items():
        bad = jb.Job(4, 0b0110, [3, 4, 5, 6], 20, "bf16", idx, np.ones(5))
        bad.idx_base, bad.val_base = list(job.idx_base), job.val_base
        bad.b_base, bad.b_stride = job.b_base, job.b_stride
        bad.c_base, bad.c_stride = job.c_base, job.c_stride
        cases.corrupt(bad, field)
        check("descriptor", jb.check_descriptor(bad.fields()) == detail, "check %s" % field)


# -----------------------------------------------------------------------------
# Error bound
# -----------------------------------------------------------------------------
def test_bound():
    rng = np.random.default_rng(4)
    exact = rng.uniform(-100, 100, (50, 8))
    magnitude = np.abs(exact) + rng.uniform(0, 50, (50, 8))
    count = rng.integers(1, 40, 50)
    bound = checker.float_bound(exact, magnitude, count)
    n = count[:, None] + 2
    reference = n * 2.0 ** -24 / (1 - n * 2.0 ** -24) * magnitude
    check("bound", np.array_equal(bound, reference), "gamma_n with n = products + 2")
    inside = (exact + bound).astype(np.float32)
    inside = np.where(inside.astype(np.float64) > exact + bound,
                      np.nextafter(inside, np.float32(-np.inf)), inside)
    outside = np.nextafter(inside, np.float32(np.inf))
    check("bound", checker.compare_float(exact, inside.astype(np.float64), bound).all(),
          "largest FP32 within the bound passes")
    check("bound", not checker.compare_float(exact, outside.astype(np.float64), bound).any(),
          "one ulp beyond the bound fails")
    below = (exact - bound).astype(np.float32)
    below = np.where(below.astype(np.float64) < exact - bound,
                     np.nextafter(below, np.float32(np.inf)), below)
    beyond = np.nextafter(below, np.float32(-np.inf))
    check("bound", checker.compare_float(exact, below.astype(np.float64), bound).all(),
          "lowest FP32 within the bound passes")
    check("bound", not checker.compare_float(exact, beyond.astype(np.float64), bound).any(),
          "one ulp below the bound fails")
    special = np.array([[np.nan, np.inf, -np.inf, 1.0]])
    bound = np.array([[np.nan, np.inf, np.inf, 0.0]])
    good = checker.compare_float(special, np.array([[np.nan, np.inf, -np.inf, 1.0]]), bound)
    wrong = checker.compare_float(special, np.array([[1.0, -np.inf, np.nan, np.nan]]), bound)
    check("bound", good.all() and not wrong.any(), "NaN and signed infinities")
    tiny = checker.float_bound(np.array([[2.0 ** -160]]), np.array([[2.0 ** -160]]), np.array([1]))
    check("bound", tiny[0, 0] >= 2 * 2.0 ** -150, "2^-150 per term below FP32 normals")
    huge = checker.compare_float(np.array([[3.5e38]]), np.array([[np.inf]]), np.array([[1e31]]))
    check("bound", huge.all(), "overflow to infinity accepted")


def test_expected():
    """Expected C against a per-element loop with math.fsum."""
    rng = np.random.default_rng(5)
    for fmt in ("fp32", "bf16", "e4m3", "int8"):
        job = cases.make_job(rng, 3, 0b010, 5, fmt, 60, extents=[4, 3, 4])
        cases.fill_operands(job, rng)
        expect = job.expected()
        values = fm.decode(job.val_bits, fmt)
        bvals = fm.decode(job.b_bits, fmt)
        ckeys, okeys = job.ckeys(), job.okeys()
        good = True
        for pos, row in enumerate(expect["rows"]):
            crow = list(job.c_rows).index(row)
            for feature in range(5):
                terms = [job.c_values[crow, feature]]
                for n in np.nonzero(okeys == row)[0]:
                    brow = list(job.b_keys).index(ckeys[n])
                    terms.append(values[n] * bvals[brow, feature])
                if fm.fmt_of(fmt).is_int:
                    want = int(fm.wrap_int32([sum(int(t) for t in terms)])[0])
                else:
                    want = math.fsum(terms)
                got = expect["value"][pos, feature]
                if fm.fmt_of(fmt).is_int:
                    good &= got == want
                else:
                    good &= abs(got - want) <= 2.0 ** -40 * max(1.0, abs(want))
        check("expected", good, "%s matches per-element sums" % fmt)


# -----------------------------------------------------------------------------
# Windows and partition
# -----------------------------------------------------------------------------
def test_windows():
    cfg = wm.Config(n_clusters=2, window_nnz=6, rc_lines=4, acc_lines=4)
    # k = 16 FP32: one line per row, B capacity 4 rows, C capacity 2 x 4 rows
    ckeys = [0, 1, 2, 3, 4, 0, 0, 0, 0, 0, 1, 2]
    okeys = [0, 0, 1, 1, 1, 2, 3, 0, 1, 2, 4, 4]
    windows = wm.split_windows(ckeys, okeys, 16, 4, cfg)
    sizes = [w.nnz for w in windows]
    causes = [w.causes for w in windows]
    check("windows", sizes == [4, 6, 2], "sizes %s" % sizes)
    check("windows", causes == [("bcap",), ("nnz",), ("end",)], "close causes %s" % (causes,))
    check("windows", windows[1].carried == [True, False, False, True],
          "carry flags %s" % windows[1].carried)
    limits = wm.counter_limits(windows)
    check("windows", limits["WIN_KEYS"] == (4 + 2 + 2,) * 2 and limits["CLOSE_NNZ"] == (1, 1),
          "counter limits")
    cfg = wm.Config(n_clusters=2, window_nnz=8, rc_lines=64, acc_lines=2)
    windows = wm.split_windows([0] * 6, [0, 1, 2, 3, 4, 0], 16, 4, cfg)
    check("windows", [w.nnz for w in windows] == [4, 2] and windows[0].causes == ("ccap",),
          "C-row capacity close")
    check("windows", windows[1].carried == [False, True], "carry of a row seen just before")
    windows = wm.split_windows([0] * 6, [0, 1, 2, 3, 0, 4], 16, 4,
                               wm.Config(n_clusters=1, window_nnz=2))
    check("windows", [w.carried for w in windows] == [[False, False], [False, False], [False, False]],
          "carry needs the previous window")
    check("windows", wm.merge_count(windows) == 6, "merges without carry")
    windows = wm.split_windows([0] * 6, [0, 1, 1, 2, 2, 3], 16, 4,
                               wm.Config(n_clusters=1, window_nnz=2))
    check("windows", windows[1].carried == [True, False] and wm.merge_count(windows) == 4,
          "carried rows merge once")


def example_graph():
    # Edges (row, key), one per nonzero; r0-k0 appears twice
    rows = [0, 0, 0, 1, 2, 3, 3]
    keys = [0, 0, 1, 0, 2, 2, 1]
    return pm.Graph(rows, keys, 4, 3)


def brute_force_best(graph, n_clusters, regs=pm.RESET_REGS):
    best = None
    for code in range(n_clusters ** graph.rows):
        placement = [(code // n_clusters ** r) % n_clusters for r in range(graph.rows)]
        value = pm.objective(graph, placement, n_clusters, regs)
        best = value if best is None else max(best, value)
    return best


def component_graph(rng, sizes, keys_per_component):
    """Disjoint complete row-key blocks in turn, shuffled within each block."""
    edges = []
    row_base = key_base = 0
    for size in sizes:
        block = [(row_base + row, key_base + key)
                 for row in range(size) for key in range(keys_per_component)]
        edges += [block[i] for i in rng.permutation(len(block))]
        row_base += size
        key_base += keys_per_component
    rows = relabel([e[0] for e in edges])
    keys = relabel([e[1] for e in edges])
    return pm.Graph(rows, keys, max(rows) + 1, max(keys) + 1)


def relabel(values):
    ids = {}
    return [ids.setdefault(v, len(ids)) for v in values]


def fixed_point(result, graph, n_clusters, c_rows_cap, carried, affinity, previous, regs):
    """No single row or key move of the refinement rules gains."""
    placement = list(result["placement"])
    homes = list(result["homes"])
    shift = n_clusters.bit_length() - 1
    capload = (regs.cap * graph.nnz) >> (8 + shift)
    room = [c_rows_cap - previous[i] for i in range(n_clusters)]
    ew = regs.alpha + regs.lambda_cut

    def use(row, cluster):
        return 0 if carried[row] and affinity[row] == cluster else 1

    load = [0] * n_clusters
    used = [0] * n_clusters
    for row, cluster in enumerate(placement):
        load[cluster] += int(graph.row_degree[row])
        used[cluster] += use(row, cluster)
    for row in range(graph.rows):
        source = placement[row]
        degree = int(graph.row_degree[row])
        hist = [0] * n_clusters
        for n in graph.row_chain[row]:
            if homes[graph.key_of[n]] >= 0:
                hist[homes[graph.key_of[n]]] += 1
        for target in range(n_clusters):
            if target == source or used[target] + use(row, target) > room[target]:
                continue
            if load[target] + degree > capload:
                continue
            gain = ew * (hist[target] - hist[source]) + pm.balance_delta(
                degree, load[source], load[target], regs)
            if affinity[row] >= 0:
                gain -= regs.move_cost * (int(target != affinity[row])
                                          - int(source != affinity[row]))
            if gain > 0:
                return False
    for key in range(graph.keys):
        hist = [0] * n_clusters
        for n in graph.key_chain[key]:
            hist[placement[graph.row_of[n]]] += 1
        current = hist[homes[key]] if homes[key] >= 0 else 0
        if max(hist) > current:
            return False
    return True


def test_partition():
    graph = example_graph()
    placement = [0, 0, 1, 1]
    # internal 6, cut 1, loads 4 and 3 around a mean of 3.5
    value = pm.score(graph, placement, 2, pm.RESET_REGS, homes=[0, 0, 1])
    check("partition", value == 6 - 1 - (4 / 256) * 0.5, "hand example at reset weights")
    scaled = pm.objective(graph, placement, 2, pm.RESET_REGS, homes=[0, 0, 1])
    check("partition", scaled == 2 * (256 * 6 - 256 * 1) - 4 * (2 * 25 - 49),
          "hand example as 256 x N x F")
    regs = pm.Regs(alpha=0x0200, lambda_cut=0x0080, lambda_bal=0x0100)
    value = pm.score(graph, placement, 2, regs, homes=[0, 0, 1])
    check("partition", value == 12 - 0.5 - 0.5, "hand example at other weights")
    homes = pm.majority_homes(graph, np.array(placement), 2)
    check("partition", list(homes) == [0, 0, 1], "majority homes, ties to the lowest cluster")
    value = pm.score(graph, [0, 1, 0, 1], 2, pm.RESET_REGS)
    # homes k0 -> 0 (2 of 3), k1 -> 0 (tie), k2 -> 0 (tie): internal 2 + 1 + 1 = 4
    check("partition", value == 4 - 3 - (4 / 256) * 0.5, "second placement")

    # Seed by hand: seeds r0 and r2, BFS adds r1 to cluster 0 and r3 to
    # cluster 1, the cap stops every refinement move
    graph = pm.Graph([0, 1, 2, 3, 0, 3], [0, 0, 1, 1, 2, 2], 4, 3)
    result = pm.place_window(None, None, n_clusters=2, window_nnz=8, c_rows_cap=4,
                             graph=graph)
    check("partition", list(result["seed_placement"]) == [0, 0, 1, 1]
          and list(result["homes"]) == [0, 1, 0], "hand seed, homes from the BFS")
    check("partition", result["objective"] == 2048 and result["score"] == 4.0
          and result["passes"] == 1 and result["moves"] == 0, "hand seed, objective 4")

    # Affinity and room by hand: ROOM = (0, 1); the carried row stays,
    # the resident row does not fit its cluster and seeds region 1, the
    # third row finds room nowhere and takes the accumulator rule
    graph = pm.Graph([0, 1, 2], [0, 1, 2], 3, 3)
    result = pm.place_window(None, None, carried=[True, False, False], affinity=[0, 0, -1],
                             previous_rows=[2, 1], n_clusters=2, window_nnz=8,
                             c_rows_cap=2, graph=graph)
    check("partition", list(result["placement"]) == [0, 1, 0]
          and result["row_lists"] == [[0, 2], [1]] and result["carried_counts"] == [1, 0]
          and result["leaving_lists"] == [[1], []] and result["rows_per_cluster"] == [2, 1],
          "affinity, row room, lists and leaving lists by hand")
    check("partition", result["key_moves"] == 3 and result["passes"] == 2,
          "homeless keys take their majority cluster")

    # Refinement needed: the resident row r1 starts on cluster 1, moves to
    # its key's cluster, and the homeless r2 then moves for balance
    graph = pm.Graph([0, 0, 1, 1, 2, 2, 3, 3], [0, 0, 0, 0, 1, 1, 1, 1], 4, 2)
    result = pm.place_window(None, None, affinity=[-1, 1, -1, -1], n_clusters=2,
                             window_nnz=8, c_rows_cap=4, graph=graph,
                             regs=pm.Regs(cap=0x200, move_cost=0))
    check("partition", list(result["seed_placement"]) == [0, 1, 0, 1]
          and list(result["placement"]) == [0, 0, 1, 1] and result["row_moves"] == 2
          and result["objective"] == 2 * 256 * 8 and result["leaving_lists"] == [[], [1]],
          "refinement reaches the optimum by hand")

    # Known optima: disjoint equal components reach F = ALPHA x W
    rng = np.random.default_rng(11)
    for clusters, sizes, keys in ((2, (3, 3), 2), (2, (2, 2), 3), (4, (2, 2, 2, 2), 2)):
        graph = component_graph(rng, sizes, keys)
        result = pm.place_window(None, None, n_clusters=clusters, window_nnz=64,
                                 c_rows_cap=8, graph=graph)
        best = clusters * pm.RESET_REGS.alpha * graph.nnz
        check("partition", result["objective"] == best,
              "%d components on %d clusters reach the optimum" % (len(sizes), clusters))
        if clusters ** graph.rows <= 4096:
            check("partition", brute_force_best(graph, clusters) == best,
                  "brute force agrees on %d components" % len(sizes))

    # Balance term of a move against a recomputed objective
    rng = np.random.default_rng(5)
    good = True
    for trial in range(200):
        nnz = int(rng.integers(10, 60))
        rows = relabel(rng.integers(0, 12, nnz).tolist())
        keys = relabel(rng.integers(0, 8, nnz).tolist())
        graph = pm.Graph(rows, keys, max(rows) + 1, max(keys) + 1)
        placement = rng.integers(0, 4, graph.rows)
        homes = rng.integers(0, 4, graph.keys)
        row = int(rng.integers(0, graph.rows))
        target = int((placement[row] + rng.integers(1, 4)) % 4)
        moved = placement.copy()
        moved[row] = target
        load = pm.loads(graph, placement, 4)
        hist = np.bincount(homes[graph.key_of[graph.row_chain[row]]], minlength=4)
        regs = pm.Regs(alpha=int(rng.integers(0, 1024)), lambda_cut=int(rng.integers(0, 1024)),
                       lambda_bal=int(rng.integers(0, 64)))
        degree = int(graph.row_degree[row])
        delta = 4 * ((regs.alpha + regs.lambda_cut) * int(hist[target] - hist[placement[row]])
                     + pm.balance_delta(degree, int(load[placement[row]]), int(load[target]),
                                        regs))
        recomputed = (pm.objective(graph, moved, 4, regs, homes)
                      - pm.objective(graph, placement, 4, regs, homes))
        good &= delta == recomputed
        good &= abs(pm.objective(graph, placement, 4, regs) / 1024.0
                    - pm.score(graph, placement, 4, regs)) < 1e-9
    check("partition", good, "row-move gain and balance delta equal the recomputed F (200 moves)")

    # Fixed point with affinities, room and the move cost
    rng = np.random.default_rng(6)
    good = True
    at_room = 0
    for trial in range(30):
        nnz = int(rng.integers(30, 160))
        rows = relabel(rng.integers(0, 24, nnz).tolist())
        keys = relabel(rng.integers(0, 14, nnz).tolist())
        graph = pm.Graph(rows, keys, max(rows) + 1, max(keys) + 1)
        carried = [bool(rng.random() < 0.3) for _ in range(graph.rows)]
        affinity = [int(rng.integers(0, 4)) if carried[r] or rng.random() < 0.3 else -1
                    for r in range(graph.rows)]
        # Rooms tight but covering every row, so no row needs the accumulator rule
        c_rows_cap = 12
        extra = [int(rng.integers(0, 5)) for _ in range(4)]
        kept = [sum(1 for r in range(graph.rows) if carried[r] and affinity[r] == i)
                for i in range(4)]
        c_rows_cap = max(c_rows_cap, max(kept) + 1)
        while sum(c_rows_cap - kept[i] - extra[i] for i in range(4)) < graph.rows:
            extra[int(np.argmax(extra))] -= 1 if max(extra) > 0 else 0
            if max(extra) == 0:
                c_rows_cap += 1
        previous = [kept[i] + extra[i] for i in range(4)]
        regs = pm.Regs(move_cost=int(rng.choice([0, 0x100, 0x400])))
        result = pm.place_window(None, None, carried=carried, affinity=affinity,
                                 previous_rows=previous, n_clusters=4, window_nnz=128,
                                 c_rows_cap=c_rows_cap, regs=regs, graph=graph)
        good &= fixed_point(result, graph, 4, c_rows_cap, carried, affinity, previous, regs)
        for cluster in range(4):
            used = sum(1 for r in range(graph.rows) if result["placement"][r] == cluster
                       and not (carried[r] and affinity[r] == cluster))
            good &= used <= c_rows_cap - previous[cluster]
            at_room += used == c_rows_cap - previous[cluster]
        listed = sorted(r for lst in result["row_lists"] for r in lst)
        good &= listed == list(range(graph.rows))
        for cluster in range(4):
            kept = [r for r in range(graph.rows)
                    if affinity[r] == cluster and result["placement"][r] == cluster]
            head = result["row_lists"][cluster][:result["carried_counts"][cluster]]
            good &= head == kept
            good &= all(result["placement"][r] == cluster for r in result["row_lists"][cluster])
        leaving = sorted(r for lst in result["leaving_lists"] for r in lst)
        good &= leaving == [r for r in range(graph.rows)
                            if affinity[r] >= 0 and result["placement"][r] != affinity[r]]
    check("partition", good and at_room > 0,
          "refinement stops where no move gains, row room kept (%d clusters at room), "
          "lists complete (30 graphs)" % at_room)

    # Command line, one window per JSON line
    folder = fresh_folder("partition")
    source = os.path.join(folder, "windows.jsonl")
    target = os.path.join(folder, "placed.jsonl")
    with open(source, "w") as out:
        out.write(json.dumps({"row_of": [0, 1, 2, 3, 0, 3], "key_of": [0, 0, 1, 1, 2, 2],
                              "n_clusters": 2, "window_nnz": 8, "c_rows_cap": 4}) + "\n")
        out.write(json.dumps({"row_of": [0, 1, 2], "key_of": [0, 1, 2],
                              "carried": [True, False, False], "affinity": [0, 0, -1],
                              "previous_rows": [2, 1], "n_clusters": 2, "window_nnz": 8,
                              "c_rows_cap": 2, "regs": {"move_cost": 0x400}}) + "\n")
    pm.main([source, target])
    with open(target) as placed:
        lines = [json.loads(line) for line in placed]
    check("partition", [line["placement"] for line in lines] == [[0, 0, 1, 1], [0, 1, 0]]
          and lines[0]["objective"] == 2048, "command line places two windows")
    shutil.rmtree(folder)

    check("partition", pm.meets_objective(-105.0, -100.0) and not pm.meets_objective(-111.0, -100.0)
          and pm.meets_objective(90.0, 100.0) and not pm.meets_objective(89.0, 100.0),
          "90 percent objective rule")
    ratio, applies = pm.balance(example_graph(), [0, 0, 1, 1], 2)
    check("partition", ratio == 4 / 3.5 and applies, "balance ratio, no row above the mean")
    ratio, applies = pm.balance(example_graph(), [0, 0, 1, 1], 4)
    check("partition", ratio == 4 / 1.75 and not applies, "row above the mean")


# -----------------------------------------------------------------------------
# Read traffic
# -----------------------------------------------------------------------------
def plain_windows(rows_per_window, keys_per_window=None):
    windows = []
    for number, rows in enumerate(rows_per_window):
        window = wm.Window(number=number, start=0)
        window.row_keys = list(rows)
        window.key_keys = list(keys_per_window[number]) if keys_per_window else []
        windows.append(window)
    return windows


def test_traffic():
    cfg = wm.Config(n_clusters=1, window_nnz=8, rc_lines=3, acc_lines=3)
    windows = plain_windows([["a", "b", "c"], ["a"], ["a", "d"], ["e"], ["f"]])
    remaining = {}
    for policy in (tr.Policy("class", classes=4), tr.Policy("lru")):
        residency = tr.RowResidency(cfg, 16, policy)
        for window in windows:
            residency.schedule(window, [0] * window.rows)
        remaining[policy.kind] = sorted(residency.where)
        counts = residency.finish()
        check("traffic", counts["merges"] == 6 and counts["evictions"] == 3,
              "%s merges and evictions by hand" % policy.label)
    check("traffic", remaining == {"class": ["a", "e", "f"], "lru": ["d", "e", "f"]},
          "class queues keep the row used in three windows, LRU the latest")
    for policy, kept in ((tr.Policy("ring", classes=4), ["a", "e", "f"]),
                         (tr.Policy("clock"), ["d", "e", "f"])):
        residency = tr.RowResidency(cfg, 16, policy)
        for window in windows:
            residency.schedule(window, [0] * window.rows)
        left = sorted(residency.where)
        counts = residency.finish()
        check("traffic", left == kept and counts["merges"] == 6 and counts["evictions"] == 3,
              "%s order by hand: keeps %s" % (policy.label, left))

    keys = plain_windows([[], [], [], [], []],
                         [["a", "b", "c"], ["a"], ["a", "d"], ["e"], ["f"]])
    fetches = tr.b_fetches(keys, cfg, 16, 4, tr.Policy("class", classes=4))
    check("traffic", fetches == {"fetches": 6, "forced": 0}, "row fetches by hand")
    fetches = tr.b_fetches(keys, cfg, 16, 4, tr.Policy("next"))
    check("traffic", fetches["fetches"] == 6, "row fetches, drop after the next window")
    # In key order the miss of d takes a as victim before a is looked up
    late = plain_windows([[], [], [], []], [["a"], ["b"], ["c"], ["d", "a"]])
    order = tr.b_fetches(late, cfg, 16, 4, tr.Policy("class", classes=4))["fetches"]
    first = tr.b_fetches(late, cfg, 16, 4, tr.Policy("class", classes=4), claims="first")
    check("traffic", order == 5 and first["fetches"] == 4,
          "claims in key order %d fetches, hits first %d" % (order, first["fetches"]))

    # Drain after the next window gives the window model's merge count
    rng = np.random.default_rng(3)
    okeys = rng.integers(0, 40, 600)
    ckeys = rng.integers(0, 30, 600)
    small = wm.Config(n_clusters=2, window_nnz=64)
    windows = wm.split_windows(ckeys, okeys, 16, 4, small)
    merges = tr.c_merges(windows, tr.sticky_placement(windows, small, 16), small, 16,
                         tr.Policy("next"))
    check("traffic", merges["merges"] == wm.merge_count(windows) and merges["moves"] == 0,
          "baseline merges equal one per run of windows")

    # Every key and row fits: one fetch per key, one merge per row
    job = cases.make_job(rng, 3, 0b001, 128, "fp32", 3000, extents=[20, 8, 10])
    figures = tr.read_beats(job, wm.PRODUCT)
    keys = len(np.unique(job.ckeys()))
    rows = len(np.unique(job.okeys()))
    check("traffic", figures["b_fetches"] == keys and figures["merges"] == rows + figures["moves"],
          "resident job: fetches %d, merges %d" % (figures["b_fetches"], figures["merges"]))
    check("traffic", figures["coord_beats"] == -(-3000 * 16 // 64)
          and figures["compute_cycles"] == 3000 * 8 / 8
          and figures["read_beats"] == figures["coord_beats"] + 8 * (keys + figures["merges"]),
          "read beats and compute cycles of an FP32 job")
    job = cases.make_job(rng, 3, 0b001, 40, "bf16", 500, extents=[4, 3, 5])
    windows = tr.level_windows(job)
    operations = sum(int(np.sum(-(-w.row_degrees() // 2))) for w in windows)
    # Two rows of two lines each take four cycles against c_lines = 3
    check("traffic", tr.compute_cycles(windows, wm.PRODUCT, 40, job.fmt) == operations * 4 / 8,
          "dot2 operations pair nonzeros of one row")
    check("traffic", tr.c_rows_level(wm.PRODUCT, 128, 4) == 32
          and tr.c_rows_level(wm.PRODUCT, 17, 3) == 96
          and max(w.rows for w in tr.level_windows(job, wm.PRODUCT, 1)) <= 8 * 64,
          "C-row level of a window")

    # Reuse-heavy tensor rule
    params = cases.ZIPF_TENSORS["reuse"]
    extents = params["extents"]
    free = extents[0] * extents[2]
    contracted = extents[1] * extents[3]
    registry = {case.name: case for case in cases.registry()}
    check("traffic", free <= 8 * tr.c_rows_level(wm.PRODUCT, 128, 4)
          and contracted <= wm.PRODUCT.b_rows_cap(128, 4)
          and not registry["perf_zipf_reuse_200k"].ci,
          "reuse-heavy tensor: rows within the C-row level, keys within the row cache")


def test_throughput():
    """Model figures of the full throughput tensors (slow, on request)."""
    for tensor in ("full", "flat", "reuse"):
        job = cases.zipf_job(np.random.default_rng(1), tensor, cases.ZIPF_NNZ)
        figures = tr.job_figures(job)
        print("%s %s" % (tensor, json.dumps(figures, indent=1)))
        if tensor == "reuse":
            check("throughput", figures["ceiling"] >= 0.65,
                  "reuse-heavy tensor allows 65 percent MAC busy")


# -----------------------------------------------------------------------------
# Checker on model-made dumps with planted errors
# -----------------------------------------------------------------------------
def run_checker(folder):
    run = checker.Checker(folder)
    run.run()
    out = io.StringIO()
    status = run.report(out)
    return status, run.misses, out.getvalue()


def edit_dump(folder, addr, new_bytes):
    """Overwrite bytes at addr inside whichever dump holds them."""
    import json
    with open(os.path.join(folder, "expect.json")) as src:
        expect = json.load(src)
    for dump in expect["dumps"]:
        if dump["addr"] <= addr < dump["addr"] + dump["bytes"]:
            path = os.path.join(folder, dump["file"])
            mem = Memory.load_hex(path)
            mem.write(addr, new_bytes)
            mem.save_hex(path)
            return
    raise KeyError("address %x not dumped" % addr)


def edit_log(folder, change):
    """Rewrite sim.log line by line."""
    path = os.path.join(folder, "sim.log")
    with open(path) as src:
        lines = [change(line) for line in src.read().splitlines()]
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")


def fresh_folder(name):
    root = os.path.normpath(os.path.join(WORK, name))
    shutil.rmtree(root, ignore_errors=True)
    os.makedirs(root)
    return root


def test_checker():
    root = fresh_folder("planted")
    try:
        for name in ("fp32_order3_c1_k20_guard", "int8_order4_c13_k17_bigext",
                     "fp32_order3_c0_k20_naninf", "slverr_rd_row"):
            folder = cases.case_by_name(name).build().write(root)
            expect = synthesize(folder)
            status, misses, text = run_checker(folder)
            check("checker", status == 0 and "CHECK PASS" in text, "%s passes clean" % name)
        folder = os.path.join(root, "fp32_order3_c1_k20_guard")
        expect = synthesize(folder)
        job = expect["jobs"][0]
        data = np.load(os.path.join(folder, job["expect_file"]))
        finite = np.argwhere(np.isfinite(data["value"]))[0]
        row, feature = int(data["rows"][finite[0]]), int(finite[1])
        exact = data["value"][finite[0], feature]
        bound = checker.float_bound(data["value"], data["magnitude"], data["count"])[finite[0], feature]
        inside = np.float32(exact + bound)
        if float(inside) > exact + bound:
            inside = np.nextafter(inside, np.float32(-np.inf))
        addr = job["c_base"] + row * job["c_stride"] + 4 * feature
        edit_dump(folder, addr, np.float32(inside).tobytes())
        status, misses, _ = run_checker(folder)
        check("checker", status == 0, "element at the bound passes")
        edit_dump(folder, addr, np.nextafter(inside, np.float32(np.inf)).tobytes())
        status, misses, text = run_checker(folder)
        check("checker", status == 1 and len(misses) == 1 and misses[0].what == "C element"
              and misses[0].row == row and misses[0].feature == feature,
              "one ulp beyond the bound is one miss")
        check("checker", "CHECK FAIL 1 misses" in text, "fail line")

        synthesize(folder)
        pad = job["c_base"] + row * job["c_stride"] + 4 * job["k"]
        guard = Memory.load_hex(os.path.join(folder, "mem.hex")).read(pad, 4)
        edit_dump(folder, pad, bytes(value ^ 0xFF for value in guard))
        status, misses, _ = run_checker(folder)
        check("checker", status == 1 and any("C padding" in m.what for m in misses),
              "guard word overwritten")

        synthesize(folder)
        edit_dump(folder, job["desc_addr"] + 0x0C, (0x12).to_bytes(4, "little"))
        status, misses, _ = run_checker(folder)
        check("checker", status == 1 and misses[0].what == "status word", "wrong status word")

        synthesize(folder)
        edit_dump(folder, job["desc_addr"] + 0x20, b"\x01")
        status, misses, _ = run_checker(folder)
        check("checker", status == 1 and "descriptor" in misses[0].what, "descriptor byte changed")

        folder = os.path.join(root, "int8_order4_c13_k17_bigext")
        expect = synthesize(folder)
        job = expect["jobs"][0]
        data = np.load(os.path.join(folder, job["expect_file"]))
        row = int(data["rows"][0])
        addr = job["c_base"] + row * job["c_stride"] + 4 * 3
        word = int(fm.acc_encode([data["value"][0, 3] + 1], "int8")[0])
        edit_dump(folder, addr, word.to_bytes(4, "little"))
        status, misses, _ = run_checker(folder)
        check("checker", status == 1 and len(misses) == 1 and misses[0].feature == 3,
              "INT32 off by one")

        folder = os.path.join(root, "fp32_order3_c0_k20_naninf")
        expect = synthesize(folder)
        job = expect["jobs"][0]
        data = np.load(os.path.join(folder, job["expect_file"]))
        special = np.argwhere(~np.isfinite(data["value"]))
        check("checker", len(special) > 0, "NaN or infinity expected somewhere")
        if len(special):
            pos, feature = special[0]
            addr = job["c_base"] + int(data["rows"][pos]) * job["c_stride"] + 4 * int(feature)
            edit_dump(folder, addr, np.float32(1.0).tobytes())
            status, misses, _ = run_checker(folder)
            check("checker", status == 1 and len(misses) == 1, "finite where NaN or inf expected")

        # A dot2 lane that pads an odd row with 0 x (last B row) instead of +0
        folder = cases.case_by_name("bf16_order3_c0_k17_special_odd").build().write(root)
        expect = synthesize(folder)
        job = expect["jobs"][0]
        data = np.load(os.path.join(folder, job["expect_file"]))
        model = cases.case_by_name("bf16_order3_c0_k17_special_odd").build().jobs[0]
        okeys, ckeys = model.okeys(), model.ckeys()
        bvals = fm.decode(model.b_bits, model.fmt)
        planted = 0
        for pos, row in enumerate(data["rows"]):
            last = ckeys[np.nonzero(okeys == row)[0][-1]]
            with np.errstate(invalid="ignore"):
                pad = 0.0 * bvals[list(model.b_keys).index(last)]
            for feature in np.nonzero(np.isnan(pad) & ~np.isnan(data["value"][pos]))[0]:
                addr = job["c_base"] + int(row) * job["c_stride"] + 4 * int(feature)
                edit_dump(folder, addr, np.float32(np.nan).tobytes())
                planted += 1
        status, misses, _ = run_checker(folder)
        check("checker", planted > 0 and status == 1 and len(misses) == planted,
              "padded dot2 product of 0 x infinity caught (%d elements)" % planted)

        folder = os.path.join(root, "slverr_rd_row")
        synthesize(folder)
        log = os.path.join(folder, "sim.log")
        with open(log) as src:
            text = src.read()
        lines = []
        for line in text.splitlines():
            fields = line.split()
            if fields[:2] == ["CSR", "130"]:
                line = "CSR 130 %08x" % (int(fields[2], 16) + 1)
            lines.append(line)
        with open(log, "w") as out:
            out.write("\n".join(lines) + "\n")
        status, misses, _ = run_checker(folder)
        check("checker", status == 1 and any("WINDOWS" in m.what for m in misses),
              "WINDOWS counter mismatch")
        os.remove(log)
        status, misses, _ = run_checker(folder)
        check("checker", status == 1 and any("sim.log" in m.what for m in misses),
              "missing log fails")
        synthesize(folder)
        os.remove(os.path.join(folder, "dump_001.hex"))
        status, misses, _ = run_checker(folder)
        check("checker", status == 1, "missing dump fails")

        # Counters of the read port and the idle split
        for offset, what in ((0x188, "RD_BEATS"), (0x190, "IDLE_WINDOW")):
            synthesize(folder)
            edit_log(folder, lambda line: "CSR %03x 00000000" % offset
                     if line.split()[:2] == ["CSR", "%03x" % offset] else line)
            status, misses, _ = run_checker(folder)
            check("checker", status == 1 and any(what in m.what for m in misses),
                  "%s read as zero" % what)

        # C_MOVE in the moved-row cases: required, bounded, exact where predicted
        move_offset = 0x100 + 8 * 24
        folder = cases.case_by_name("move_fp32_k511_ccap_lowbal_seed1").build().write(root)
        expect = synthesize(folder)
        moves = expect["counters"]["c_move"]
        status, misses, _ = run_checker(folder)
        check("checker", status == 0 and moves["required"] == 1,
              "move_fp32_k511_ccap_lowbal_seed1 passes clean and requires a move")
        for value, what in ((0, "reads zero"), (moves["upper"] + 1, "above the rows")):
            synthesize(folder)
            edit_log(folder, lambda line: "CSR %03x %08x" % (move_offset, value)
                     if line.split()[:2] == ["CSR", "%03x" % move_offset] else line)
            status, misses, _ = run_checker(folder)
            check("checker", status == 1 and any(what in m.what for m in misses),
                  "C_MOVE of %d caught" % value)
        synthesize(folder)
        merges = expect["counters"]["distinct_rows"] + moves["required"] + 1
        edit_log(folder, lambda line: "CSR 180 %08x" % merges
                 if line.split()[:2] == ["CSR", "180"] else line)
        status, misses, _ = run_checker(folder)
        check("checker", status == 1 and any("rows left at the end" in m.what for m in misses),
              "MERGES one above the rows left at the end")
        folder = cases.case_by_name("move_fp32_k511_ccap_lowcap_seed1").build().write(root)
        expect = synthesize(folder)
        moves = expect["counters"]["c_move"]
        status, misses, _ = run_checker(folder)
        check("checker", status == 0 and moves["exact_job"],
              "move_fp32_k511_ccap_lowcap_seed1 is exactly predicted")
        wrong = moves["model_moves"] + 1
        edit_log(folder, lambda line: "CSR %03x %08x" % (move_offset, wrong)
                 if line.split()[:2] == ["CSR", "%03x" % move_offset] else line)
        status, misses, _ = run_checker(folder)
        check("checker", status == 1 and any("differs from the model" in m.what for m in misses),
              "C_MOVE one above the exactly predicted moves")

        # Merge order: the whole sum and then the first window's prefix
        folder = cases.case_by_name("resident_evict_return_k512").build().write(root)
        expect = synthesize(folder)
        status, misses, _ = run_checker(folder)
        check("checker", status == 0, "resident_evict_return_k512 passes clean")
        entry = expect["order_rows"][0]
        first = fm.acc_encode(np.asarray([entry["prefixes"][0]["value"]]), entry["format"])[0]
        line = np.zeros(16, dtype="<u4")
        line[:entry["width"]] = first
        late = "MEMWR %016x %s %016x" % (entry["addr"], line.tobytes()[::-1].hex(),
                                         (1 << (4 * entry["width"])) - 1)
        edit_log(folder, lambda text: text + "\n" + late
                 if text.startswith("MEMWR %016x" % entry["addr"]) else text)
        status, misses, _ = run_checker(folder)
        check("checker", status == 1 and any("out of window order" in m.what for m in misses),
              "merge of an earlier window after the whole sum")
    finally:
        shutil.rmtree(root)


def test_cases(ci_only):
    """Every case passes the checker on dumps made from its own expectations."""
    root = fresh_folder("cases")
    for case in cases.registry():
        if ci_only and not case.ci:
            continue
        folder = case.build().write(root)
        synthesize(folder)
        status, misses, text = run_checker(folder)
        check("cases", status == 0, "%s on model-made dumps" % case.name)
        shutil.rmtree(folder)


def main():
    parser = argparse.ArgumentParser(description="Self-test of the model and checker.")
    parser.add_argument("--all-cases", action="store_true",
                        help="check every case on model-made dumps, not only the CI subset")
    parser.add_argument("--throughput", action="store_true",
                        help="also run the traffic model on the 200,000-nonzero tensors")
    args = parser.parse_args()
    tests = [test_formats, test_keys, test_descriptor, test_bound, test_expected,
             test_windows, test_partition, test_traffic, test_checker,
             lambda: test_cases(not args.all_cases)]
    names = ["formats", "keys", "descriptor", "bound", "expected", "windows", "partition",
             "traffic", "checker", "cases"]
    if args.throughput:
        tests.append(test_throughput)
        names.append("throughput")
    for name, test in zip(names, tests):
        before = len(RESULTS)
        test()
        group = RESULTS[before:]
        failed = sum(1 for _, ok, _ in group if not ok)
        print("%-12s %3d checks, %d failed" % (name, len(group), failed))
    failed = sum(1 for _, ok, _ in RESULTS if not ok)
    print("%d checks ran, %d failed" % (len(RESULTS), failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
