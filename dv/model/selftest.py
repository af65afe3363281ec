#!/usr/bin/env python3
# =============================================================================
# selftest.py : self-test of the reference model and checker
# =============================================================================

import argparse
import io
import math
import os
import shutil
import struct
import sys

import ml_dtypes
import numpy as np

from dsk_model import cases, checker, formats as fm, job as jb, partition as pm
from dsk_model import window as wm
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


def test_partition():
    graph = example_graph()
    placement = [0, 0, 1, 1]
    # internal 6, cut 1, loads 4 and 3 around a mean of 3.5
    value = pm.score(graph, placement, 2, pm.RESET_REGS, homes=[0, 0, 1])
    check("partition", value == 6 - 1 - (4 / 256) * 0.5, "hand example at reset weights")
    regs = pm.Regs(alpha=0x0200, lambda_cut=0x0080, lambda_bal=0x0100)
    value = pm.score(graph, placement, 2, regs, homes=[0, 0, 1])
    check("partition", value == 12 - 0.5 - 0.5, "hand example at other weights")
    homes = pm.majority_homes(graph, np.array(placement), 2)
    check("partition", list(homes) == [0, 0, 1], "majority homes, ties to the lowest cluster")
    value = pm.score(graph, [0, 1, 0, 1], 2, pm.RESET_REGS)
    # homes k0 -> 0 (2 of 3), k1 -> 0 (tie), k2 -> 0 (tie): internal 2 + 1 + 1 = 4
    check("partition", value == 4 - 3 - (4 / 256) * 0.5, "second placement")

    rng = np.random.default_rng(6)
    for trial in range(20):
        nnz = int(rng.integers(30, 120))
        rows = rng.integers(0, 20, nnz)
        keys = rng.integers(0, 12, nnz)
        _, rows = np.unique(rows, return_inverse=True)
        _, keys = np.unique(keys, return_inverse=True)
        graph = pm.Graph(rows, keys, rows.max() + 1, keys.max() + 1)
        result = pm.partition(graph, 4, 64, 128)
        placement, homes = result["placement"], result["homes"]
        base = pm.score(graph, placement, 4, pm.RESET_REGS, homes)
        cap = pm.RESET_REGS.cap_ratio * nnz / 4
        load = pm.loads(graph, placement, 4)
        gain = False
        for row in range(graph.rows):
            for target in range(4):
                if target == placement[row] or load[target] + graph.row_degree[row] > cap:
                    continue
                moved = placement.copy()
                moved[row] = target
                gain |= pm.score(graph, moved, 4, pm.RESET_REGS, homes) > base
        for key in range(graph.keys):
            for target in range(4):
                moved = homes.copy()
                moved[key] = target
                gain |= pm.score(graph, placement, 4, pm.RESET_REGS, moved) > base
        if gain or result["score"] < result["seed_score"]:
            check("partition", False, "refinement trial %d left a gaining move" % trial)
            return
    check("partition", True, "refinement ends where no single move gains (20 graphs)")
    check("partition", pm.meets_objective(-105.0, -100.0) and not pm.meets_objective(-111.0, -100.0)
          and pm.meets_objective(90.0, 100.0) and not pm.meets_objective(89.0, 100.0),
          "90 percent objective rule")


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
    args = parser.parse_args()
    tests = (test_formats, test_keys, test_descriptor, test_bound, test_expected,
             test_windows, test_partition, test_checker,
             lambda: test_cases(not args.all_cases))
    names = ("formats", "keys", "descriptor", "bound", "expected", "windows", "partition",
             "checker", "cases")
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
