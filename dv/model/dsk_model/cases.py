# =============================================================================
# cases.py : top-level case matrix and directed cases
# =============================================================================

import itertools
import zlib

import numpy as np

from . import formats as fm
from . import job as jb
from . import long_jobs
from . import moves
from . import phases
from . import resident
from . import traffic as tm
from . import window as wm
from .build import (CSR_CNT_BASE, CSR_CTRL, CSR_ERR_ADDR_HI, CSR_ERR_ADDR_LO,
                    CSR_ERR_CAUSE, CSR_ERR_NNZ, CSR_ID, CSR_IRQ_ENABLE,
                    CSR_IRQ_STATUS, CSR_PART_ALPHA, CSR_PART_BUDGET,
                    CSR_PART_CAP, CSR_PART_CTRL, CSR_PART_LBAL, CSR_PART_LCUT,
                    CSR_PART_MOVE_COST, CSR_WIN_CTRL,
                    CSR_RING_HEAD, CSR_RING_HI, CSR_RING_LO, CSR_RING_TAIL,
                    CSR_STATUS, CSR_VERSION, COUNTERS, CTRL_ABORT, CTRL_ENABLE,
                    CTRL_RESUME, INIT_CYCLES, STATUS_HALTED, STATUS_INIT, CaseBuild,
                    max_cycles, place)
from .memory import LINE_BYTES, Memory

FORMAT_ORDER = ["fp32", "bf16", "fp16", "e4m3", "e5m2", "int8"]
K_VALUES = [1, 2, 15, 16, 17, 20, 128, 512]
MATRIX_EXTENT = {2: 40, 3: 24, 4: 12, 5: 9, 6: 7}

# Throughput tensors: order 4, modes 1 and 3 contracted, FP32, k = 128
ZIPF_EXTENTS = (128, 1024, 128, 1024)
ZIPF_CMASK = 0b1010
ZIPF_TENSORS = {
    "full": {"exponents": (1.5, 1.8, 1.5, 1.8), "seed": 0x5A11},
    "flat": {"exponents": (1.3, 1.8, 1.3, 1.8), "seed": 0xF1A7},
    # Every output row fits one window's C-row level and every key the row cache
    "reuse": {"exponents": (1.0, 1.5, 1.0, 1.5), "seed": 0x4E05,
              "extents": (16, 32, 16, 16)},
}
ZIPF_NNZ = 200000
ZIPF_NNZ_CI = 600

# Requirement targets
MAC_BUSY_MIN = 0.65
B_READS_MAX = 1.15


def case_seed(name):
    return zlib.crc32(name.encode())


def modes_tag(cmask):
    return "".join(str(m) for m in range(6) if cmask >> m & 1)


# -----------------------------------------------------------------------------
# Job construction
# -----------------------------------------------------------------------------
def make_job(rng, order, cmask, k, fmt, nnz, extents=None, idx=None, cin=True,
             values=None):
    fmt = fm.fmt_of(fmt)
    if extents is None:
        high = MATRIX_EXTENT[order]
        extents = [int(rng.integers(2, high + 1)) for _ in range(order)]
    if idx is None:
        idx = np.stack([rng.integers(0, e, size=nnz) for e in extents], axis=1)
    idx = np.asarray(idx, dtype=np.uint64).reshape(-1, order)
    if values is None:
        values = fm.random_values(rng, idx.shape[0], fmt)
    job = jb.Job(order, cmask, extents, k, fmt, idx, values)
    job.cin_nonzero = cin
    return job


def fill_operands(job, rng, b_values=None, sample_rows=8):
    """B rows for every key that occurs (all when small); C_in for reached rows."""
    keys = np.unique(job.ckeys()) if job.nnz else np.zeros(0, np.uint64)
    if job.p_c <= 256:
        keys = np.arange(job.p_c, dtype=np.uint64)
    if b_values is None:
        b_values = fm.random_values(rng, len(keys) * job.k, job.fmt).reshape(len(keys), job.k)
    job.set_b(keys, b_values)
    rows = np.unique(job.okeys()) if job.nnz else np.zeros(0, np.uint64)
    if job.p_f <= 256:
        rows = np.arange(job.p_f, dtype=np.uint64)
    else:
        extra = rng.integers(0, job.p_f, size=sample_rows, dtype=np.uint64)
        rows = np.unique(np.concatenate([rows, extra]))
    if job.cin_nonzero:
        cin = fm.random_acc(rng, len(rows) * job.k, job.fmt).reshape(len(rows), job.k)
    else:
        cin = np.zeros((len(rows), job.k))
    job.set_c(rows, cin)
    return job


def build_job(b, order, cmask, k, fmt, nnz, cin=True, b_pad=0, c_pad=0,
              extents=None, idx=None, values=None, b_values=None):
    job = make_job(b.rng, order, cmask, k, fmt, nnz, extents, idx, cin, values)
    fill_operands(job, b.rng, b_values)
    place(job, b.layout, b_pad, c_pad)
    job.garbage = bool(b.seed & 1)
    assert jb.check_descriptor(job.fields()) == jb.DESC_OK
    return job


def plain_job(b, fmt="fp32", k=16, nnz=120, order=3, cmask=0b010):
    return build_job(b, order, cmask, k, fmt, nnz, cin=True,
                     c_pad=int(b.rng.integers(0, 2)))


def single_run(b, jobs, ring="ring"):
    if ring not in b.rings:
        b.new_ring(ring)
    for job in jobs:
        if job not in b.jobs:
            b.add_job(job, ring)
    b.random_mem_cfg()
    b.start_ring(ring)
    b.run_jobs(len(jobs), jobs)
    b.read_counters(jobs[-1])
    b.finish()


def wait_init(b):
    b.line("wait %d" % (INIT_CYCLES + 100))
    b.csr_rd(CSR_STATUS, STATUS_INIT, 0x7)


# -----------------------------------------------------------------------------
# Use case 1 matrix
# -----------------------------------------------------------------------------
def contraction_sets():
    sets = []
    for order in range(2, 7):
        for size in (1, 2, 3):
            for modes in itertools.combinations(range(order), size):
                sets.append((order, sum(1 << m for m in modes)))
    return sets


def matrix_entries():
    entries = []
    for number, (order, cmask) in enumerate(contraction_sets()):
        fmt = FORMAT_ORDER[number % len(FORMAT_ORDER)]
        k = K_VALUES[number % len(K_VALUES)]
        cin = number % 2 == 0
        name = "%s_order%d_c%s_k%d_%s" % (fmt, order, modes_tag(cmask), k,
                                          "cin" if cin else "zero")
        entries.append({"name": name, "order": order, "cmask": cmask, "fmt": fmt,
                        "k": k, "cin": cin, "ci": number % 7 == 0})
    return entries


def matrix_nnz(k):
    return int(min(240, max(48, 4000 // -(-k // 16))))


def matrix_case(entry):
    def build(b):
        nnz = matrix_nnz(entry["k"])
        job = build_job(b, entry["order"], entry["cmask"], entry["k"], entry["fmt"], nnz,
                        cin=entry["cin"], b_pad=int(b.rng.integers(0, 2)),
                        c_pad=int(b.rng.integers(0, 2)))
        single_run(b, [job])
    return build


def sweep_case(fmt, k):
    def build(b):
        nnz = matrix_nnz(k)
        job = build_job(b, 3, 0b001, k, fmt, nnz, cin=True, c_pad=1)
        single_run(b, [job])
    return build


# -----------------------------------------------------------------------------
# Corner cases
# -----------------------------------------------------------------------------
def case_duplicates(fmt, order, cmask, k):
    def build(b):
        nnz = 160
        extents = [int(b.rng.integers(3, 8)) for _ in range(order)]
        base = np.stack([b.rng.integers(0, e, size=nnz // 4) for e in extents], axis=1)
        picks = b.rng.integers(0, nnz // 4, size=nnz)
        job = build_job(b, order, cmask, k, fmt, nnz, extents=extents, idx=base[picks])
        single_run(b, [job])
    return build


def case_big_extents(fmt, order, cmask, k, extents):
    def build(b):
        nnz = 150
        extents_u = [int(e) for e in extents]
        idx = np.stack([b.rng.integers(0, e, size=nnz, dtype=np.uint64) for e in extents_u], 1)
        # A few nonzeros at the top of every extent
        idx[:4] = np.array(extents_u, dtype=np.uint64) - 1
        job = build_job(b, order, cmask, k, fmt, nnz, extents=extents_u, idx=idx)
        assert job.p_c > 1 << 32 or job.p_f > 1 << 32 or max(extents_u) > (1 << 32) - 2
        single_run(b, [job])
    return build


def case_one_key(fmt, k):
    def build(b):
        nnz = 300
        extents = [5, 40, 40]
        idx = np.stack([np.full(nnz, 3), b.rng.integers(0, 40, nnz), b.rng.integers(0, 40, nnz)], 1)
        job = build_job(b, 3, 0b001, k, fmt, nnz, extents=extents, idx=idx)
        single_run(b, [job])
    return build


def case_one_row(fmt, k):
    def build(b):
        nnz = 300
        extents = [6, 30, 30, 6]
        idx = np.stack([np.full(nnz, 2), b.rng.integers(0, 30, nnz),
                        b.rng.integers(0, 30, nnz), np.full(nnz, 5)], 1)
        job = build_job(b, 4, 0b0110, k, fmt, nnz, extents=extents, idx=idx)
        single_run(b, [job])
    return build


def case_guard(fmt, k, c_pad, b_pad):
    def build(b):
        job = build_job(b, 3, 0b010, k, fmt, 140, cin=True, b_pad=b_pad, c_pad=c_pad)
        single_run(b, [job])
    return build


def sequence_idx(order, extents, ckey_list, okey_list, cmask):
    """Indices whose keys follow the given sequences."""
    cmodes, fmodes = jb.mode_sets(order, cmask)
    idx = np.zeros((len(ckey_list), order), dtype=np.uint64)
    cidx = np.unravel_index(np.asarray(ckey_list, dtype=np.int64), [extents[m] for m in cmodes])
    for pos, m in enumerate(cmodes):
        idx[:, m] = cidx[pos]
    if fmodes:
        fidx = np.unravel_index(np.asarray(okey_list, dtype=np.int64), [extents[m] for m in fmodes])
        for pos, m in enumerate(fmodes):
            idx[:, m] = fidx[pos]
    return idx


def case_k512_bcap(b):
    cfg = b.cfg
    cap = cfg.b_rows_cap(512, 4)
    extents = [4, 4, 2 * cap + 44]
    nnz = cap + 72
    keys = b.rng.permutation(extents[2])[:nnz]
    rows = b.rng.integers(0, 16, nnz)
    idx = sequence_idx(3, extents, keys, rows, 0b100)
    job = build_job(b, 3, 0b100, 512, "fp32", nnz, extents=extents, idx=idx)
    single_run(b, [job])


def c_rows_window(cfg, k):
    """C rows at which a window closes, at the reset C-row level."""
    return cfg.n_clusters * tm.c_rows_level(cfg, k, tm.C_LEVEL_RESET)


def case_k512_ccap(b):
    cap = c_rows_window(b.cfg, 512)
    extents = [8, 20, 20]
    nnz = cap + 72
    rows = b.rng.permutation(400)[:nnz]
    keys = b.rng.integers(0, 8, nnz)
    idx = sequence_idx(3, extents, keys, rows, 0b001)
    job = build_job(b, 3, 0b001, 512, "fp32", nnz, extents=extents, idx=idx)
    single_run(b, [job])


def case_k512_alternating_keys(b):
    cap = b.cfg.b_rows_cap(512, 4)
    extents = [2 * cap, 2, 4]
    first = b.rng.permutation(cap)
    second = cap + b.rng.permutation(cap)
    keys = np.concatenate([first, second, first, second])
    rows = b.rng.integers(0, 8, len(keys))
    idx = sequence_idx(3, extents, keys, rows, 0b001)
    job = build_job(b, 3, 0b001, 512, "fp32", len(keys), extents=extents, idx=idx)
    single_run(b, [job])


def case_recurring_rows(k, rows_per_window, windows, nnz_per_window):
    """Two row sets in alternate windows; rows_per_window None is the C-row close."""
    def build(b):
        rows = rows_per_window or c_rows_window(b.cfg, k)
        extents = [16, 16, -(-2 * rows // 16)]
        set_a = b.rng.permutation(rows)
        set_b = rows + b.rng.permutation(rows)
        okeys = []
        for number in range(windows):
            chosen = set_a if number % 2 == 0 else set_b
            seq = np.concatenate([chosen, b.rng.choice(chosen, nnz_per_window - len(chosen))])
            okeys.append(b.rng.permutation(seq))
        okeys = np.concatenate(okeys)
        keys = b.rng.integers(0, 16, len(okeys))
        idx = sequence_idx(3, extents, keys, okeys, 0b010)
        job = build_job(b, 3, 0b010, k, "fp32", len(okeys), extents=extents, idx=idx)
        single_run(b, [job])
    return build


def case_drain_backlog(nnz):
    """Windows closing on C-row capacity behind a slow, congested memory."""
    def build(b):
        extents = [40, 8, 40]
        okeys = b.rng.permutation(1600)[:nnz]
        keys = b.rng.integers(0, 8, nnz)
        idx = sequence_idx(3, extents, keys, okeys, 0b010)
        job = build_job(b, 3, 0b010, 128, "fp32", nnz, extents=extents, idx=idx)
        b.new_ring()
        b.add_job(job)
        b.mem_cfg(200, 300, 1, 30, 1)
        b.start_ring()
        b.run_jobs(1, [job])
        b.read_counters(job)
        b.finish()
    return build


def odd_degree_idx(rng, extents, rows, cmask):
    """Output rows each with an odd number of nonzeros (1, 3 or 5)."""
    order = len(extents)
    cmodes, fmodes = jb.mode_sets(order, cmask)
    p_f = jb.extent_product(extents, fmodes)
    p_c = jb.extent_product(extents, cmodes)
    chosen = rng.permutation(p_f)[:rows]
    okeys = np.repeat(chosen, rng.choice([1, 3, 5], size=rows))
    okeys = rng.permutation(okeys)
    ckeys = rng.integers(0, p_c, len(okeys))
    return sequence_idx(order, extents, ckeys, okeys, cmask)


def special_b(rng, fmt, keys, k):
    fmt = fm.fmt_of(fmt)
    values = fm.random_values(rng, keys * k, fmt).reshape(keys, k)
    if fmt.is_int:
        values[0, :] = -128
        values[1, ::2] = 127
        values[2, 1::3] = -128
        return values
    has_inf = fmt.code != fm.FMT_E4M3
    for key in range(keys):
        if key % 3 == 0 and has_inf:
            values[key, (key * 5) % k] = np.inf
        elif key % 3 == 1 and has_inf:
            values[key, (key * 7 + 1) % k] = -np.inf
        elif key % 6 == 2:
            values[key, (key * 3 + 2) % k] = np.nan
    return values


def case_special_b(fmt, k, odd):
    def build(b):
        extents = [6, 8, 7]
        if odd:
            idx = odd_degree_idx(b.rng, extents, 40, 0b001)
        else:
            idx = np.stack([b.rng.integers(0, e, 150) for e in extents], 1)
        job = make_job(b.rng, 3, 0b001, k, fmt, len(idx), extents=extents, idx=idx)
        fill_operands(job, b.rng, b_values=special_b(b.rng, fmt, 6, k))
        place(job, b.layout, 0, 1)
        single_run(b, [job])
    return build


def case_underflow(fmt):
    def build(b):
        nnz = 160
        extents = [6, 10, 10]
        idx = np.stack([b.rng.integers(0, e, nnz) for e in extents], 1)
        rng = b.rng
        if fmt == "bf16":
            low, high = -84, -60
        else:
            low, high = -80, -64
        scale = np.exp2(rng.integers(low, high, nnz))
        values = fm.quantize(rng.choice([-1.0, 1.0], nnz) * rng.uniform(1, 2, nnz) * scale, fmt)
        job = make_job(rng, 3, 0b001, 16, fmt, nnz, extents=extents, idx=idx,
                       values=values, cin=False)
        bscale = np.exp2(rng.integers(low, high, (6, 16)))
        bvals = fm.quantize(rng.uniform(1, 2, (6, 16)) * bscale, fmt)
        fill_operands(job, rng, b_values=bvals)
        place(job, b.layout)
        single_run(b, [job])
    return build


def case_cancel(b):
    nnz = 200
    extents = [5, 12, 12]
    half = np.stack([b.rng.integers(0, e, nnz // 2) for e in extents], 1)
    idx = np.concatenate([half, half])
    big = fm.quantize(b.rng.uniform(1, 2, nnz // 2) * 2.0 ** 20, "fp32")
    values = np.concatenate([big, -big])
    job = make_job(b.rng, 3, 0b001, 16, "fp32", nnz, extents=extents, idx=idx, values=values)
    order = b.rng.permutation(nnz)
    job.idx = job.idx[order]
    job.values = job.values[order]
    job.val_bits = fm.encode(job.values, job.fmt)
    fill_operands(job, b.rng)
    place(job, b.layout)
    single_run(b, [job])


def case_heavy_rows(b):
    window = b.cfg.window_nnz
    # One heavy row more than there are clusters, each too heavy to share a
    # cluster under PART_CAP, so the last fits under no cap. The product
    # build gets nine rows of 226, and the two-cluster build three of 170.
    clusters = b.cfg.n_clusters
    heavy = [min(226, (window - 2) // (clusters + 1))] * (clusters + 1)
    rest = window - sum(heavy)
    extents = [64, 32, 32]
    okeys = np.concatenate([np.full(n, row) for row, n in enumerate(heavy)]
                           + [9 + b.rng.integers(0, 900, rest)])
    okeys = b.rng.permutation(okeys)
    keys = b.rng.integers(0, 64, len(okeys))
    idx = sequence_idx(3, extents, keys, okeys, 0b001)
    job = build_job(b, 3, 0b001, 16, "fp32", len(okeys), extents=extents, idx=idx)
    single_run(b, [job])


def case_zero_nnz(b):
    b.new_ring()
    empty = build_job(b, 3, 0b001, 16, "fp32", 0)
    good = plain_job(b, "bf16", 20, 100)
    b.add_job(empty)
    b.add_job(good)
    single_run(b, [empty, good])


def case_ring_mixed(b):
    """Back-to-back jobs sharing keys with different k, format and B."""
    extents = [10, 12, 9]
    nnz = 150
    idx = np.stack([b.rng.integers(0, e, nnz) for e in extents], 1)
    jobs = []
    for fmt, k in (("fp32", 128), ("bf16", 20), ("int8", 17), ("e5m2", 1)):
        shuffled = idx[b.rng.permutation(nnz)]
        jobs.append(build_job(b, 3, 0b010, k, fmt, nnz, extents=extents, idx=shuffled))
    b.new_ring(high=True)
    for job in jobs:
        b.add_job(job)
    single_run(b, jobs)


def case_ring_wrap(b):
    """Sixty-six small jobs, so RING_HEAD and RING_TAIL wrap."""
    b.new_ring()
    b.extra_mem["ring_second.hex"] = Memory()
    first = []
    for number in range(63):
        fmt = FORMAT_ORDER[number % 6]
        first.append(b.add_job(build_job(b, 2, 0b01, 1 + number % 20, fmt, 3 + number % 5)))
    second = []
    for slot in (63, 0, 1):
        job = build_job(b, 3, 0b100, 16, "fp16", 20)
        b.rings["ring"]["jobs"].append(job)
        job.desc_addr = b.rings["ring"]["base"] + jb.DESC_BYTES * slot
        target = b.extra_mem["ring_second.hex"]
        target.write(job.desc_addr, job.descriptor(b.rng))
        job.write_arrays(target)
        job.write_operands(target, b.rng)
        b.jobs.append(job)
        second.append(job)
    b.random_mem_cfg()
    b.start_ring()
    b.run_jobs(63, first)
    b.line("mem ring_second.hex")
    b.run_jobs(66, second)
    b.read_counters(second[-1])
    b.finish()


# -----------------------------------------------------------------------------
# Errors, abort and reset
# -----------------------------------------------------------------------------
DESC_ERRORS = {
    "order": jb.FIELD_ORDER,
    "cmask": jb.FIELD_CMASK,
    "extent": jb.FIELD_EXTENT,
    "keywidth": jb.FIELD_KEYWIDTH,
    "k": jb.FIELD_K,
    "format": jb.FIELD_FORMAT,
    "align": jb.FIELD_ALIGN,
    "stride": jb.FIELD_STRIDE,
    "addr": jb.FIELD_ADDR,
    "overlap": jb.FIELD_OVERLAP,
}


def corrupt(job, field):
    fields = job.fields()
    if field == "order":
        job.overrides["order"] = 7
    elif field == "cmask":
        job.overrides["cmask"] = job.cmask | (1 << job.order)
    elif field == "extent":
        extent = list(fields["extent"])
        extent[1] = 0
        job.overrides["extent"] = extent
    elif field == "keywidth":
        extent = list(fields["extent"])
        for m in job.cmodes:
            extent[m] = 1 << 24
        job.overrides["extent"] = extent
    elif field == "k":
        job.overrides["k"] = 513
    elif field == "format":
        job.overrides["format"] = 6
    elif field == "align":
        job.overrides["val_base"] = job.val_base + 32
    elif field == "stride":
        job.overrides["c_stride"] = jb.round_up(job.c_row_bytes, LINE_BYTES) - LINE_BYTES // 2
    elif field == "addr":
        job.overrides["b_base"] = (1 << 64) - LINE_BYTES
    elif field == "overlap":
        job.overrides["c_base"] = job.b_base + job.b_stride
    assert jb.check_descriptor(job.fields()) == DESC_ERRORS[field], field


def case_desc_error(field):
    def build(b):
        b.new_ring()
        bad = make_job(b.rng, 3, 0b011, 32, "fp32", 60)
        fill_operands(bad, b.rng)
        place(bad, b.layout)
        corrupt(bad, field)
        bad.fail(jb.CAUSE_DESC, DESC_ERRORS[field], "untouched")
        b.add_job(bad)
        good = b.add_job(plain_job(b, "bf16", 20, 100))
        b.random_mem_cfg()
        b.start_ring()
        b.csr_wr(CSR_RING_HEAD, 2)
        b.expect_error(jb.CAUSE_DESC, DESC_ERRORS[field], [bad], err_addr=bad.desc_addr, tail=1)
        b.resume()
        b.line("wait_done %d" % max_cycles([good], b.cfg))
        b.csr_rd(CSR_STATUS, STATUS_INIT, 0x7)
        b.read_counters(good)
        b.finish()
    return build


def case_index_error(mode, position, value):
    def build(b):
        b.new_ring()
        bad = make_job(b.rng, 4, 0b0101, 16, "fp32", 150)
        fill_operands(bad, b.rng)
        place(bad, b.layout)
        bad.idx[position, mode] = value if value is not None else bad.extents[mode]
        bad.bad_nnz = position
        bad.fail(jb.CAUSE_INDEX, mode)
        b.add_job(bad)
        good = b.add_job(plain_job(b, "e4m3", 16, 120))
        b.random_mem_cfg()
        b.start_ring()
        b.csr_wr(CSR_RING_HEAD, 2)
        b.expect_error(jb.CAUSE_INDEX, mode, [bad], err_addr=0, err_nnz=position, tail=1)
        b.resume()
        b.line("wait_done %d" % max_cycles([good], b.cfg))
        b.csr_rd(CSR_STATUS, STATUS_INIT, 0x7)
        b.read_counters(good)
        b.finish()
    return build


AXI_STREAMS = {
    "rd_desc": (jb.CAUSE_RDERR, 0),
    "rd_coord": (jb.CAUSE_RDERR, 1),
    "rd_row": (jb.CAUSE_RDERR, 2),
    "rd_merge": (jb.CAUSE_RDERR, 3),
    "wr_merge": (jb.CAUSE_WRERR, 4),
    "wr_status": (jb.CAUSE_WRERR, 5),
}


def case_axi_error(stream, resp):
    def build(b):
        cause, detail = AXI_STREAMS[stream]
        b.new_ring()
        bad = build_job(b, 3, 0b001, 32, "fp32", 200)
        b.add_job(bad)
        good = b.add_job(plain_job(b, "int8", 20, 120))
        if stream == "rd_desc":
            low, high = bad.desc_addr, bad.desc_addr + jb.DESC_BYTES
            command = "err_rd"
            bad.fail(cause, detail, "untouched")
        elif stream == "rd_coord":
            low = bad.idx_base[1] + LINE_BYTES * 2
            high = low + LINE_BYTES
            command = "err_rd"
            bad.fail(cause, detail)
        elif stream == "rd_row":
            key = bad.ckeys()[bad.nnz // 2]
            low = bad.b_addr(key)
            high = low + LINE_BYTES
            command = "err_rd"
            bad.fail(cause, detail)
        elif stream in ("rd_merge", "wr_merge"):
            row = bad.okeys()[bad.nnz // 2]
            low = bad.c_addr(row)
            high = low + LINE_BYTES
            command = "err_rd" if stream == "rd_merge" else "err_wr"
            bad.fail(cause, detail)
        else:
            low, high = bad.desc_addr, bad.desc_addr + LINE_BYTES
            command = "err_wr"
            # C is complete before the status write, which fails
            bad.status_values = [bad.status_init]
            bad.c_check = "exact"
        b.random_mem_cfg()
        b.start_ring()
        b.line("%s %016x %016x %d" % (command, low, high, resp))
        b.csr_wr(CSR_RING_HEAD, 2)
        if stream == "wr_status":
            b.expect_error(cause, detail, [bad], err_addr=bad.desc_addr, resp=resp, tail=1)
        else:
            b.expect_error(cause, detail, [bad], resp=resp, tail=1,
                           addr_window=(low - 64 * LINE_BYTES, high))
        b.line("err_clear")
        b.resume()
        b.line("wait_done %d" % max_cycles([good], b.cfg))
        b.csr_rd(CSR_STATUS, STATUS_INIT, 0x7)
        b.read_counters(good)
        b.finish()
    return build


def case_abort(nnz, delay, lat):
    def build(b):
        b.new_ring()
        bad = build_job(b, 4, 0b0011, 128, "fp32", nnz)
        bad.fail(jb.CAUSE_ABORT, 0)
        b.add_job(bad)
        good = b.add_job(plain_job(b, "bf16", 128, 150))
        b.mem_cfg(lat[0], lat[1], 1, 10, 1)
        b.start_ring()
        wait_init(b)
        b.csr_wr(CSR_RING_HEAD, 2)
        b.line("wait %d" % delay)
        b.line("abort")
        b.line("expect_quiet %d" % (2000 + 64 * 64 + 2 * lat[1] + 100))
        b.expect_error(jb.CAUSE_ABORT, 0, [bad], err_addr=0, tail=1)
        b.resume()
        b.line("wait_done %d" % max_cycles([good], b.cfg))
        b.csr_rd(CSR_STATUS, STATUS_INIT, 0x7)
        b.read_counters(good)
        b.finish()
    return build


def case_reset(nnz, delay):
    def build(b):
        b.new_ring()
        b.new_ring("second", high=True)
        busy = build_job(b, 3, 0b010, 128, "fp32", nnz)
        busy.c_check = "loose"
        busy.status_values = [busy.status_init, jb.status_done()]
        b.add_job(busy)
        good = b.add_job(plain_job(b, "fp16", 33, 150), ring="second")
        b.mem_cfg(40, 120, 1, 10, 1)
        b.start_ring()
        wait_init(b)
        b.csr_wr(CSR_RING_HEAD, 1)
        b.line("wait %d" % delay)
        b.line("reset 16")
        b.csr_rd(CSR_ID, 0x44534B54)
        b.csr_rd(CSR_STATUS, 0, 0x3)
        b.csr_rd(CSR_RING_TAIL, 0, 0x3F)
        b.csr_rd(CSR_CTRL, 0, 0x7)
        b.start_ring("second")
        b.run_jobs(1, [good])
        b.read_counters(good)
        b.finish()
    return build


CSR_RESET = [
    (CSR_ID, 0x44534B54, 0xFFFFFFFF),
    (CSR_VERSION, 0x00010000, 0xFFFFFFFF),
    (CSR_CTRL, 0, 0x7),
    (CSR_STATUS, 0, 0xF3),
    (CSR_RING_LO, 0, 0xFFFFFFFF),
    (CSR_RING_HI, 0, 0xFFFFFFFF),
    (CSR_RING_HEAD, 0, 0x3F),
    (CSR_RING_TAIL, 0, 0x3F),
    (CSR_IRQ_STATUS, 0, 0x3),
    (CSR_IRQ_ENABLE, 0, 0x3),
    (CSR_ERR_CAUSE, 0, 0x3FF0F),
    (CSR_ERR_ADDR_LO, 0, 0xFFFFFFFF),
    (CSR_ERR_ADDR_HI, 0, 0xFFFFFFFF),
    (CSR_ERR_NNZ, 0, 0xFFFFFFFF),
    (CSR_PART_ALPHA, 0x0100, 0xFFFF),
    (CSR_PART_LCUT, 0x0100, 0xFFFF),
    (CSR_PART_LBAL, 0x0004, 0xFFFF),
    (CSR_PART_BUDGET, 0x2000, 0xFFFF),
    (CSR_PART_CAP, 0x0126, 0xFFFF),
    (CSR_PART_CTRL, 0, 0x1),
    (CSR_PART_MOVE_COST, 0x0400, 0xFFFF),
    (CSR_WIN_CTRL, 0x4, 0xF),
]


def case_csr(b):
    b.line("reset 4")
    # Every register at its reset value, the first read in the first cycle
    for ofs, value, mask in CSR_RESET:
        b.csr_rd(ofs, value, mask)
    for index in range(len(COUNTERS)):
        b.csr_rd(CSR_CNT_BASE + 8 * index, 0)
        b.csr_rd(CSR_CNT_BASE + 8 * index + 4, 0)
    for ofs in (0x028, 0x02C, 0x060, 0x0FC, 0x100 + 8 * len(COUNTERS), 0xFFC):
        b.line("csr_rd_err %03x" % ofs)
    b.line("csr_wr_err 028 12345678")
    b.line("csr_wr_err ffc ffffffff")
    b.csr_wr(CSR_ID, 0)
    b.csr_rd(CSR_ID, 0x44534B54)
    b.csr_wr(CSR_RING_TAIL, 0x15)
    b.csr_rd(CSR_RING_TAIL, 0, 0x3F)
    b.csr_wr(CSR_RING_LO, 0xFFFFFFFF)
    b.csr_rd(CSR_RING_LO, 0xFFFFFF80)
    b.csr_wr(CSR_RING_HI, 0x89ABCDEF)
    b.csr_rd(CSR_RING_HI, 0x89ABCDEF)
    b.csr_wr(CSR_PART_ALPHA, 0x1234)
    b.csr_rd(CSR_PART_ALPHA, 0x1234, 0xFFFF)
    b.csr_wr(CSR_PART_BUDGET, 0x0040)
    b.csr_rd(CSR_PART_BUDGET, 0x0040, 0xFFFF)
    b.csr_wr(CSR_IRQ_ENABLE, 0x3)
    b.csr_rd(CSR_IRQ_ENABLE, 0x3, 0x3)
    b.csr_wr(CSR_IRQ_STATUS, 0x3)
    b.csr_rd(CSR_IRQ_STATUS, 0, 0x3)
    # ABORT and RESUME with no job and not halted have no effect
    b.csr_wr(CSR_CTRL, CTRL_ABORT | CTRL_RESUME)
    b.csr_rd(CSR_CTRL, 0, 0x7)
    b.csr_rd(CSR_STATUS, 0, 0x3)
    b.line("wait %d" % (INIT_CYCLES + 100))
    b.csr_rd(CSR_STATUS, STATUS_INIT, 0xF7)
    # Reset again: written registers return to their reset values
    b.line("reset 3")
    b.csr_rd(CSR_PART_ALPHA, 0x0100, 0xFFFF)
    b.csr_rd(CSR_RING_LO, 0)
    b.csr_rd(CSR_RING_HI, 0)
    b.csr_rd(CSR_IRQ_ENABLE, 0, 0x3)
    b.csr_rd(CSR_PART_BUDGET, 0x2000, 0xFFFF)
    b.line("end")


# -----------------------------------------------------------------------------
# Throughput tensors
# -----------------------------------------------------------------------------
def zipf_job(rng, tensor, nnz, cin=False):
    params = ZIPF_TENSORS[tensor]
    # Indices come from the tensor's own stream, so every variant draws the
    # same distribution and the reduced variant is a prefix of the full one.
    extents = params.get("extents", ZIPF_EXTENTS)
    index_rng = np.random.default_rng(params["seed"])
    relabels = [index_rng.permutation(e) for e in extents]
    weights = []
    for extent, exponent in zip(extents, params["exponents"]):
        w = 1.0 / np.arange(1, extent + 1, dtype=np.float64) ** exponent
        weights.append(np.cumsum(w / w.sum()))
    uniform = index_rng.random((ZIPF_NNZ, 4))[:nnz]
    idx = np.zeros((nnz, 4), dtype=np.uint64)
    for m in range(4):
        rank = np.minimum(np.searchsorted(weights[m], uniform[:, m], side="right"),
                          extents[m] - 1)
        idx[:, m] = relabels[m][rank]
    return make_job(rng, 4, ZIPF_CMASK, 128, "fp32", nnz, extents=extents,
                    idx=idx, cin=cin)


def case_perf(tensor, nnz, targets):
    def build(b):
        job = zipf_job(b.rng, tensor, nnz, cin=True)
        fill_operands(job, b.rng, sample_rows=64)
        place(job, b.layout)
        b.new_ring()
        b.add_job(job)
        b.mem_cfg(200, 200, 1, 0, 0)
        b.start_ring()
        b.run_jobs(1, [job])
        b.read_counters(job)
        b.measure = {"targets": targets, "mac_busy_min": MAC_BUSY_MIN,
                     "b_reads_max": B_READS_MAX, "tensor": tensor}
        b.finish()
    return build


# -----------------------------------------------------------------------------
# Registry
# -----------------------------------------------------------------------------
# Two-cluster, 512-nonzero build: the matrix's CI sets hold every format, every
# order and every k, and the window cases close on both capacities.
SMALL_CI = {entry["name"] for entry in matrix_entries() if entry["ci"]} | {
    "fp32_order3_c2_k512_bcap",
    "fp32_order3_c0_k512_ccap",
    "fp32_order3_c1_k512_recur",
    "fp32_order3_c1_k1_guard",
}


# Write response profiles of the memory model, as wr_cfg LAT_MIN LAT_MAX
# HOLD HOLD_MAX REORDER. A case takes the profile that its seed picks, or
# none, and so keeps the default of 1 to 4 cycles.
WRITE_PROFILES = {
    "wr_fixed_300": (300, 300, 0, 0, 0),
    "wr_random_20_700": (20, 700, 0, 0, 1),
    "wr_held_12": (1, 4, 12, 1500, 1),
}
WRITE_PROFILE_SHARE = 8

# Throughput and idle figures are measured with short write responses
WRITE_PROFILE_EXCLUDED_GROUPS = {"perf"}
WRITE_PROFILE_EXCLUDED = {"heavy_row_window_k128"}


def write_profile(name, group):
    if group in WRITE_PROFILE_EXCLUDED_GROUPS or name in WRITE_PROFILE_EXCLUDED:
        return None
    names = sorted(WRITE_PROFILES)
    pick = case_seed(name) % WRITE_PROFILE_SHARE
    return names[pick] if pick < len(names) else None


class Case:
    def __init__(self, name, build, ci, group, note, small_ci=False):
        self.name = name
        self.build_fn = build
        self.ci = ci
        self.small_ci = small_ci
        self.group = group
        self.note = note
        self.wr_profile = write_profile(name, group)

    def build(self, cfg=wm.PRODUCT):
        state = CaseBuild(self.name, case_seed(self.name), cfg)
        self.build_fn(state)
        if self.wr_profile is not None:
            state.script.insert(2, "wr_cfg %d %d %d %d %d" % WRITE_PROFILES[self.wr_profile])
            # Completion limits assume short write responses, so they are
            # doubled where every merge write waits longer.
            for index, line in enumerate(state.script):
                words = line.split()
                if len(words) == 2 and words[0] in ("wait_done", "wait_irq"):
                    state.script[index] = "%s %d" % (words[0], 2 * int(words[1]))
        return state


def registry():
    cases = []

    def add(name, build, ci, group, note, small_ci=None):
        if small_ci is None:
            small_ci = name in SMALL_CI
        cases.append(Case(name, build, ci, group, note, small_ci))

    for entry in matrix_entries():
        add(entry["name"], matrix_case(entry), entry["ci"], "matrix",
            "order %d, modes %s contracted" % (entry["order"], modes_tag(entry["cmask"])))
    for fmt in FORMAT_ORDER:
        for k in K_VALUES:
            add("%s_order3_c0_k%d_sweep" % (fmt, k), sweep_case(fmt, k), False, "sweep",
                "format and k sweep")

    add("fp32_order3_c1_k16_dup", case_duplicates("fp32", 3, 0b010, 16), True, "corner",
        "duplicate coordinates")
    add("int8_order4_c13_k20_dup", case_duplicates("int8", 4, 0b1010, 20), False, "corner",
        "duplicate coordinates")
    add("int8_order4_c13_k17_bigext",
        case_big_extents("int8", 4, 0b1010, 17, [70000, 70001, 69999, 70003]), True, "corner",
        "extent products above 2^32")
    add("fp32_order5_c024_k16_bigext",
        case_big_extents("fp32", 5, 0b10101, 16, [4096, 3000017, 4095, 2000003, 4097]),
        False, "corner", "extent products above 2^32")
    add("fp16_order3_c0_k16_maxidx",
        case_big_extents("fp16", 3, 0b001, 16, [0xFFFFFFFF, 0xFFFF0001, 0xFFFF]), False,
        "corner", "32-bit extents and indices, output key at bit 47")
    add("bf16_order3_c0_k20_onekey", case_one_key("bf16", 20), True, "corner",
        "every nonzero on one contraction key")
    add("fp32_order4_c12_k128_onerow", case_one_row("fp32", 128), True, "corner",
        "every nonzero in one output row")
    add("int8_order4_c12_k1_onerow", case_one_row("int8", 1), False, "corner",
        "every nonzero in one output row")
    add("fp32_order4_c12_k16_onerow", case_one_row("fp32", 16), True, "corner",
        "every nonzero in one output row, same-line distance")
    add("fp32_order4_c12_k1_onerow", case_one_row("fp32", 1), False, "corner",
        "every nonzero in one output row, same-line distance")
    add("fp32_order3_c1_k1_guard", case_guard("fp32", 1, 2, 1), True, "corner",
        "k = 1 with guard words in the row padding")
    add("fp32_order3_c1_k20_guard", case_guard("fp32", 20, 1, 2), True, "corner",
        "k = 20 with guard words in the row padding")
    add("e4m3_order3_c1_k1_guard", case_guard("e4m3", 1, 1, 1), False, "corner",
        "k = 1 in FP8")
    add("fp32_order3_c2_k512_bcap", case_k512_bcap, True, "window",
        "window closes on B-row capacity")
    add("fp32_order3_c0_k512_ccap", case_k512_ccap, True, "window",
        "window closes on C-row capacity")
    add("fp32_order3_c0_k512_altkeys", case_k512_alternating_keys, True, "window",
        "capacity windows with alternating B row sets")
    add("fp32_order3_c1_k512_recur", case_recurring_rows(512, None, 4, 128), True,
        "window", "rows recurring every other window, capacity-closed windows")
    add("fp32_order3_c1_k16_recur_full", case_recurring_rows(16, 256, 5, 2048), False,
        "window", "rows recurring every other full window")
    add("fp32_order3_c1_k128_backlog", case_drain_backlog(700), True, "window",
        "drains queued behind a slow memory while windows fill")
    add("fp32_order3_c0_k16_heavyrows", case_heavy_rows, False, "window",
        "nine rows above the balance cap")
    add("fp32_order3_c0_k20_naninf", case_special_b("fp32", 20, False), True, "special",
        "NaN and infinity in B")
    add("fp16_order3_c0_k16_naninf", case_special_b("fp16", 16, False), False, "special",
        "NaN and infinity in B")
    for fmt in ("bf16", "e5m2", "e4m3", "int8"):
        add("%s_order3_c0_k17_special_odd" % fmt, case_special_b(fmt, 17, True),
            fmt in ("bf16", "int8"), "special", "special B values, odd row degrees")
    add("bf16_order3_c0_k16_underflow", case_underflow("bf16"), True, "special",
        "products below the FP32 subnormal range")
    add("fp32_order3_c0_k16_subnormal", case_underflow("fp32"), False, "special",
        "subnormal inputs and sums")
    add("fp32_order3_c0_k16_cancel", case_cancel, True, "special", "cancelling duplicates")

    add("ring_zero_nnz", case_zero_nnz, True, "ring", "zero-nonzero job then a job")
    add("ring_mixed_shared_keys", case_ring_mixed, True, "ring",
        "back-to-back jobs, different k, format and B, shared keys")
    add("ring_wrap_66", case_ring_wrap, False, "ring", "ring pointers wrap")

    for field in DESC_ERRORS:
        add("desc_err_%s" % field, case_desc_error(field), True, "error",
            "malformed descriptor, then a good job")
    add("index_err_mode2", case_index_error(2, 77, None), True, "error",
        "index equal to its extent, then a good job")
    add("index_err_mode0_max", case_index_error(0, 3, 0xFFFFFFFF), False, "error",
        "index 2^32 - 1, then a good job")
    for stream in AXI_STREAMS:
        add("slverr_%s" % stream, case_axi_error(stream, 2), True, "error",
            "SLVERR, then a good job")
    add("decerr_rd_row", case_axi_error("rd_row", 3), False, "error",
        "DECERR, then a good job")
    add("decerr_wr_merge", case_axi_error("wr_merge", 3), False, "error",
        "DECERR, then a good job")
    add("abort_traffic", case_abort(600, 300, (50, 150)), True, "error",
        "abort under traffic, then a good job")
    add("abort_traffic_full", case_abort(6000, 3000, (200, 200)), False, "error",
        "abort under full traffic, then a good job")
    add("reset_traffic", case_reset(600, 500), True, "reset",
        "reset in mid-traffic, first-cycle access, then a good job")
    add("csr_reset_values", case_csr, True, "reset",
        "register reset values, access rules, first-cycle access")
    for name, build, group, note in phases.phase_cases():
        add(name, build, name in phases.PHASE_CI, group, note)
    for name, build, group, note in resident.resident_cases():
        add(name, build, name in resident.RESIDENT_CI, group, note,
            name in resident.RESIDENT_SMALL_CI)

    for name, build, group, note in moves.move_cases():
        add(name, build, name in moves.MOVE_CI, group, note, name in moves.MOVE_SMALL_CI)

    for name, build, ci, small_ci, group, note in review_cases():
        add(name, build, ci, group, note, small_ci)

    for name, build, ci, small_ci, group, note in long_jobs.long_cases():
        add(name, build, ci, group, note, small_ci)

    add("perf_zipf_full_600", case_perf("full", ZIPF_NNZ_CI, False), True, "perf",
        "throughput tensor, reduced")
    add("perf_zipf_full_20k", case_perf("full", 20000, False), False, "perf",
        "throughput tensor, reduced")
    add("perf_zipf_full_200k", case_perf("full", ZIPF_NNZ, True), False, "perf",
        "throughput tensor")
    add("perf_zipf_flat_200k", case_perf("flat", ZIPF_NNZ, True), False, "perf",
        "throughput tensor")
    add("perf_zipf_reuse_200k", case_perf("reuse", ZIPF_NNZ, True), False, "perf",
        "reuse-heavy throughput tensor")

    from . import cases_random
    for name, build, note in cases_random.reduced_cases():
        add(name, build, False, "random", note, False)
    return cases


def case_by_name(name):
    for case in registry():
        if case.name == name:
            return case
    drawn = random_case(name)
    if drawn is None:
        raise KeyError(name)
    return drawn


def random_case(name):
    """A drawn case of the random sweep, found from its name, or None."""
    from . import cases_random
    build = cases_random.case_by_name(name)
    if build is None:
        return None
    return Case(name, build, False, "random", "random draw")


# -----------------------------------------------------------------------------
# Schedule and partition stress at the top level
# -----------------------------------------------------------------------------
def scaled(cfg, count):
    """A product-size count scaled to the configuration's cluster count."""
    return max(1, count * cfg.n_clusters // 8)


def fresh_rows(start, count, rng):
    return start + rng.permutation(count)


def case_single_nonzero_rows(fmt, k, windows):
    """Consecutive full windows in which every nonzero has its own row."""
    def build(b):
        nnz = windows * b.cfg.window_nnz
        rows = b.rng.permutation(nnz)
        keys = b.rng.integers(0, 64, nnz)
        extents = [-(-nnz // 64), 64, 64]
        idx = sequence_idx(3, extents, keys, rows, 0b010)
        job = build_job(b, 3, 0b010, k, fmt, nnz, extents=extents, idx=idx)
        resident.check_windows(b, job, windows, wm.CLOSE_NNZ)
        single_run(b, [job])
    return build


def case_light_rows(k, windows, nnz_scale):
    """Windows closing at the C-row level, each on fresh rows of one or two nonzeros."""
    def build(b):
        rows = c_rows_window(b.cfg, k)
        nnz = rows * nnz_scale // 2
        okeys = []
        for number in range(windows):
            own = fresh_rows(number * rows, rows, b.rng)
            extra = b.rng.choice(own[1:], nnz - rows, replace=False)
            okeys.append(np.concatenate([own[:1], b.rng.permutation(np.concatenate([own[1:], extra]))]))
        okeys = np.concatenate(okeys)
        keys = b.rng.integers(0, 128, len(okeys))
        extents = [-(-windows * rows // 16), 128, 16]
        idx = sequence_idx(3, extents, keys, okeys, 0b010)
        job = build_job(b, 3, 0b010, k, "fp32", len(okeys), extents=extents, idx=idx)
        resident.check_windows(b, job, windows, wm.CLOSE_CCAP)
        single_run(b, [job])
    return build


def case_hot_rows(windows):
    """Four hot rows in every window beside light rows that are new in each window.

    At k = 128 each window holds exactly the C-row level: the hot rows are
    carried from window to window, and the first nonzero of the next window
    is a new light row, which closes the window.
    """
    def build(b):
        k = 128
        level = c_rows_window(b.cfg, k)
        hot = 4
        hot_nnz = scaled(b.cfg, 120)
        light = level - hot
        light_nnz = scaled(b.cfg, 544)
        key_extent = 400
        okeys = []
        ckeys = []
        for number in range(windows):
            light_rows = fresh_rows(hot + number * light, light, b.rng)
            extra = b.rng.choice(light_rows, light_nnz - light)
            body = np.concatenate([np.repeat(np.arange(hot), hot_nnz), light_rows[1:], extra])
            seq = np.concatenate([light_rows[:1], b.rng.permutation(body)])
            # Hot rows keep to their own keys, light rows share a pool
            keys = b.rng.integers(hot * 40, key_extent, len(seq))
            hot_mask = seq < hot
            keys[hot_mask] = seq[hot_mask] * 40 + b.rng.integers(0, 40, int(hot_mask.sum()))
            okeys.append(seq)
            ckeys.append(keys)
        okeys = np.concatenate(okeys)
        ckeys = np.concatenate(ckeys)
        extents = [-(-(hot + windows * light) // 16), key_extent, 16]
        idx = sequence_idx(3, extents, ckeys, okeys, 0b010)
        job = build_job(b, 3, 0b010, k, "fp32", len(okeys), extents=extents, idx=idx)
        resident.check_windows(b, job, windows, wm.CLOSE_CCAP)
        resident.run_traced(b, job, list(range(hot)) + [int(r) for r in okeys[:20] if r >= hot])
    return build


def case_long_short(k):
    """A full window, then long and short windows in turn, the last one short.

    Every window after the first holds exactly the C-row level, half of it
    rows of the window before and half new rows, and starts with a new row,
    so each window closes on C rows where the next one begins.
    """
    def build(b):
        cfg = b.cfg
        level = c_rows_window(cfg, k)
        sizes = [cfg.window_nnz, scaled(cfg, 1024), scaled(cfg, 384), scaled(cfg, 1024),
                 scaled(cfg, 384)]
        first_rows = level * 3 // 4
        okeys = []
        next_row = 0
        previous = None
        for number, size in enumerate(sizes):
            if previous is None:
                own = fresh_rows(0, first_rows, b.rng)
                next_row = first_rows
                lead = own[:1]
                rest = own[1:]
            else:
                new = fresh_rows(next_row, level - level // 2, b.rng)
                next_row += len(new)
                kept = b.rng.choice(previous, level // 2, replace=False)
                lead = new[:1]
                rest = np.concatenate([new[1:], kept])
            own = np.concatenate([lead, rest])
            extra = b.rng.choice(own, size - len(own))
            okeys.append(np.concatenate([lead, b.rng.permutation(np.concatenate([rest, extra]))]))
            previous = own
        okeys = np.concatenate(okeys)
        keys = b.rng.integers(0, 300, len(okeys))
        extents = [-(-next_row // 16), 300, 16]
        idx = sequence_idx(3, extents, keys, okeys, 0b010)
        job = build_job(b, 3, 0b010, k, "fp32", len(okeys), extents=extents, idx=idx)
        windows = tm.level_windows(job, cfg)
        assert [w.nnz for w in windows] == sizes, [w.nnz for w in windows]
        resident.run_traced(b, job, [int(r) for r in okeys[:24]])
    return build


def case_one_row_full(fmt, k, extra, keys=1000):
    """WINDOW_NNZ nonzeros on one output row, plus extra nonzeros for the next window."""
    def build(b):
        nnz = b.cfg.window_nnz + extra
        extents = [4, keys, 4]
        idx = np.stack([np.full(nnz, 1), b.rng.integers(0, keys, nnz), np.full(nnz, 2)], 1)
        job = build_job(b, 3, 0b010, k, fmt, nnz, extents=extents, idx=idx)
        windows = tm.level_windows(job, b.cfg)
        assert windows[0].nnz == b.cfg.window_nnz and windows[0].rows == 1
        single_run(b, [job])
    return build


def slow_memory(build):
    """The same case behind a slow, congested memory, so drains queue."""
    def wrapped(b):
        b.random_mem_cfg = lambda: b.mem_cfg(200, 400, 1, 50, 1)
        build(b)
    return wrapped


# -----------------------------------------------------------------------------
# Register and ring rules under traffic
# -----------------------------------------------------------------------------
def counter_rd(b, name, value):
    index = COUNTERS.index(name)
    b.csr_rd(CSR_CNT_BASE + 8 * index, value)
    b.csr_rd(CSR_CNT_BASE + 8 * index + 4, 0)


def check_window_counters(b, job, c_level):
    """Exact window counters of a job closed at the given C-row level."""
    windows = tm.level_windows(job, b.cfg, min(c_level, 8) if c_level else 8)
    limits = wm.counter_limits(windows)
    counter_rd(b, "CLOSE_HASH", 0)
    for name in ("WINDOWS", "WIN_KEYS", "CLOSE_NNZ", "CLOSE_BCAP", "CLOSE_CCAP"):
        low, high = limits[name]
        if low == high:
            counter_rd(b, name, low)


def level_job(b, k, rows, fmt="fp32"):
    """Rows of two nonzeros each in random order, a few keys."""
    okeys = b.rng.permutation(np.concatenate([np.arange(rows), np.arange(rows)]))
    keys = b.rng.integers(0, 24, len(okeys))
    extents = [-(-rows // 8), 24, 8]
    idx = sequence_idx(3, extents, keys, okeys, 0b010)
    return build_job(b, 3, 0b010, k, fmt, len(okeys), extents=extents, idx=idx)


def case_win_ctrl_levels(b):
    """C_LEVEL 2, then 0 and 9 (both act as 8) and 4, each written during the job before.

    WIN_CTRL is sampled when a job starts, so each job's window counters
    follow the level that was written before it started.
    """
    k = 512
    rows = 2 * b.cfg.n_clusters * b.cfg.c_rows_cap(k) + 3
    levels = [2, 0, 9, 4]
    jobs = [level_job(b, k, rows) for _ in levels]
    b.new_ring()
    for job in jobs:
        b.add_job(job)
    b.random_mem_cfg()
    b.csr_wr(CSR_WIN_CTRL, levels[0])
    b.csr_rd(CSR_WIN_CTRL, levels[0], 0xF)
    b.start_ring()
    for number, job in enumerate(jobs):
        b.csr_wr(CSR_RING_HEAD, number + 1)
        if number + 1 < len(jobs):
            # The next level goes in once this job reads B, so during the job
            b.line("wait_rd %016x %016x 1 %d" % (job.b_base, job.b_end(), max_cycles([job], b.cfg)))
            b.csr_wr(CSR_WIN_CTRL, levels[number + 1])
            b.csr_rd(CSR_WIN_CTRL, levels[number + 1], 0xF)
        b.line("wait_done %d" % max_cycles([job], b.cfg))
        b.csr_rd(CSR_RING_TAIL, number + 1, 0x3F)
        if number + 1 < len(jobs):
            check_window_counters(b, job, levels[number])
    b.csr_rd(CSR_IRQ_STATUS, 0x1, 0x3)
    b.read_counters(jobs[-1])
    b.finish()


def case_win_ctrl_level(level, k=512):
    """One job at C_LEVEL written before it starts, then a job at the reset level."""
    def build(b):
        rows = 2 * b.cfg.n_clusters * b.cfg.c_rows_cap(k) + 3
        job = level_job(b, k, rows)
        after = plain_job(b, "fp32", 16, 150)
        b.new_ring()
        b.add_job(job)
        b.add_job(after)
        b.random_mem_cfg()
        b.csr_wr(CSR_WIN_CTRL, level)
        b.start_ring()
        b.csr_wr(CSR_RING_HEAD, 1)
        b.line("wait_done %d" % max_cycles([job], b.cfg))
        b.csr_rd(CSR_RING_TAIL, 1, 0x3F)
        check_window_counters(b, job, level)
        b.csr_wr(CSR_WIN_CTRL, 4)
        b.run_jobs(2, [after])
        b.read_counters(after)
        b.finish()
    return build


def case_abort_level8(b):
    """ABORT of a k = 512 job at C_LEVEL 8 once it reads B, then a job at the reset level."""
    k = 512
    rows = 2 * b.cfg.n_clusters * b.cfg.c_rows_cap(k) + 3
    bad = level_job(b, k, rows)
    bad.fail(jb.CAUSE_ABORT, 0)
    good = plain_job(b, "fp32", 16, 150)
    b.new_ring()
    b.add_job(bad)
    b.add_job(good)
    b.random_mem_cfg()
    b.csr_wr(CSR_WIN_CTRL, 8)
    b.start_ring()
    b.csr_wr(CSR_RING_HEAD, 2)
    b.line("wait_rd %016x %016x 1 %d" % (bad.b_base, bad.b_end(), max_cycles([bad], b.cfg)))
    b.line("abort")
    b.expect_error(jb.CAUSE_ABORT, 0, [bad], err_addr=0, tail=1)
    b.csr_wr(CSR_WIN_CTRL, 4)
    b.resume()
    b.line("wait_done %d" % max_cycles([good], b.cfg))
    b.csr_rd(CSR_STATUS, STATUS_INIT | (jb.CAUSE_ABORT << 4), 0xF7)
    b.read_counters(good)
    b.finish()


def case_ring_head_moves(b):
    """RING_HEAD written forward and back while jobs run.

    The block compares RING_HEAD with RING_TAIL between jobs only, so jobs
    added during a job follow it, and of a head written back and forth
    during a job only the last value counts.
    """
    jobs = [plain_job(b, fmt, k, 200) for fmt, k in
            (("fp32", 64), ("bf16", 33), ("int8", 20), ("fp16", 128), ("e5m2", 17))]
    b.new_ring()
    for job in jobs:
        b.add_job(job)
    b.random_mem_cfg()
    b.start_ring()
    b.csr_wr(CSR_RING_HEAD, 1)
    b.line("wait_rd %016x %016x 1 %d" % (jobs[0].b_base, jobs[0].b_end(), max_cycles(jobs[:1], b.cfg)))
    b.csr_wr(CSR_RING_HEAD, 3)
    b.line("wait_done %d" % max_cycles(jobs[:3], b.cfg))
    b.csr_rd(CSR_RING_TAIL, 3, 0x3F)
    # Head moved back and forth during a job
    b.csr_wr(CSR_RING_HEAD, 4)
    b.line("wait_rd %016x %016x 1 %d" % (jobs[3].b_base, jobs[3].b_end(), max_cycles(jobs[3:4], b.cfg)))
    b.csr_wr(CSR_RING_HEAD, 3)
    b.csr_wr(CSR_RING_HEAD, 4)
    b.line("wait_done %d" % max_cycles(jobs[3:4], b.cfg))
    b.csr_rd(CSR_RING_TAIL, 4, 0x3F)
    b.line("wait 3000")
    b.csr_rd(CSR_RING_TAIL, 4, 0x3F)
    b.csr_rd(CSR_STATUS, STATUS_INIT, 0x7)
    b.run_jobs(5, jobs[4:])
    b.read_counters(jobs[-1])
    b.finish()


def case_zero_nnz_rules(b):
    """Zero-nonzero jobs: no traffic but the descriptor and status, and the checks still run.

    Every array, B and C range of the first job answers DECERR, so any read
    or write there would end it in error. The second job has K = 513 and
    must end on descriptor check 5.
    """
    empty = build_job(b, 3, 0b001, 16, "fp32", 0)
    bad = make_job(b.rng, 3, 0b010, 32, "fp16", 0)
    fill_operands(bad, b.rng)
    place(bad, b.layout)
    corrupt(bad, "k")
    bad.fail(jb.CAUSE_DESC, jb.FIELD_K, "untouched")
    good = plain_job(b, "int8", 33, 150)
    b.new_ring()
    for job in (empty, bad, good):
        b.add_job(job)
    b.random_mem_cfg()
    low = min(empty.idx_base[:empty.order] + [empty.val_base])
    high = max(empty.idx_base[:empty.order] + [empty.val_base]) + LINE_BYTES
    for start, end in ((low, high), (empty.b_base, empty.b_end()), (empty.c_base, empty.c_end())):
        b.line("err_rd %016x %016x 3" % (start, end))
        b.line("err_wr %016x %016x 3" % (start, end))
    b.start_ring()
    b.csr_wr(CSR_RING_HEAD, 1)
    b.line("wait_done %d" % max_cycles([empty], b.cfg))
    b.csr_rd(CSR_STATUS, STATUS_INIT, 0xF7)
    b.csr_rd(CSR_IRQ_STATUS, 0x1, 0x3)
    b.csr_rd(CSR_ERR_CAUSE, 0)
    b.csr_wr(CSR_IRQ_STATUS, 0x3)
    b.line("err_clear")
    b.csr_wr(CSR_RING_HEAD, 3)
    b.expect_error(jb.CAUSE_DESC, jb.FIELD_K, [bad], err_addr=bad.desc_addr, tail=2)
    b.resume()
    b.line("wait_done %d" % max_cycles([good], b.cfg))
    b.csr_rd(CSR_STATUS, STATUS_INIT | (jb.CAUSE_DESC << 4), 0xF7)
    b.read_counters(good)
    b.finish()


def case_status_after_responses(b):
    """Late write responses hold back the status write, RING_TAIL and the interrupt.

    Job 0 is one window, so every row merges once. Its C write responses
    come 3,000 cycles late, and once every C write has been requested,
    RING_TAIL and IRQ_STATUS must stay put for 2,500 cycles. Job 1's
    status write response comes 2,000 cycles late, and RING_TAIL and
    IRQ_STATUS must stay put for 1,500 cycles after its request.
    """
    first = plain_job(b, "fp32", 20, 150)
    second = plain_job(b, "bf16", 48, 150)
    b.new_ring()
    b.add_job(first)
    b.add_job(second)
    assert len(tm.level_windows(first, b.cfg)) == 1
    rows = len(np.unique(first.okeys()))
    b.mem_cfg(10, 60, 1, 10, 1)
    b.line("wr_delay %016x %016x 3000" % (first.c_base, first.c_end()))
    b.start_ring()
    b.csr_wr(CSR_RING_HEAD, 1)
    b.line("wait_wr %016x %016x %d %d" % (first.c_base, first.c_end(),
                                          rows * b.cfg.c_lines(first.k), max_cycles([first], b.cfg)))
    for _ in range(2):
        b.csr_rd(CSR_RING_TAIL, 0, 0x3F)
        b.csr_rd(CSR_IRQ_STATUS, 0, 0x3)
        b.csr_rd(CSR_STATUS, STATUS_INIT | 0x1, 0x7)
        b.line("wait 2500")
    b.line("wait_done %d" % max_cycles([first], b.cfg))
    b.csr_rd(CSR_IRQ_STATUS, 0x1, 0x3)
    b.csr_wr(CSR_IRQ_STATUS, 0x3)
    status_line = second.desc_addr
    b.line("wr_delay %016x %016x 2000" % (status_line, status_line + LINE_BYTES))
    b.csr_wr(CSR_RING_HEAD, 2)
    b.line("wait_wr %016x %016x 1 %d" % (status_line, status_line + LINE_BYTES,
                                         max_cycles([second], b.cfg)))
    for _ in range(2):
        b.csr_rd(CSR_RING_TAIL, 1, 0x3F)
        b.csr_rd(CSR_IRQ_STATUS, 0, 0x3)
        b.line("wait 1500")
    b.line("wait_done %d" % max_cycles([second], b.cfg))
    b.csr_rd(CSR_IRQ_STATUS, 0x1, 0x3)
    b.read_counters(second)
    b.finish()


# -----------------------------------------------------------------------------
# Abort points and error registers
# -----------------------------------------------------------------------------
def case_abort_descriptor_read(b):
    """ABORT while the descriptor read is outstanding behind a slow memory."""
    b.new_ring()
    bad = plain_job(b, "fp32", 20, 150)
    bad.fail(jb.CAUSE_ABORT, 0, "untouched")
    b.add_job(bad)
    good = b.add_job(plain_job(b, "bf16", 16, 150))
    b.mem_cfg(300, 400, 1, 0, 0)
    b.start_ring()
    wait_init(b)
    b.csr_wr(CSR_RING_HEAD, 2)
    b.line("wait_rd %016x %016x 1 2000" % (bad.desc_addr, bad.desc_addr + jb.DESC_BYTES))
    b.line("abort")
    b.expect_error(jb.CAUSE_ABORT, 0, [bad], err_addr=0, tail=1)
    b.mem_cfg(1, 60, 1, 10, 1)
    b.resume()
    b.line("wait_done %d" % max_cycles([good], b.cfg))
    b.csr_rd(CSR_STATUS, STATUS_INIT, 0x7)
    b.csr_rd(CSR_IRQ_STATUS, 0x1, 0x3)
    b.read_counters(good)
    b.finish()


def case_abort_without_job(b):
    """ABORT while a job waits for STATUS.INIT, for ENABLE and for RESUME: no effect."""
    b.new_ring()
    first = b.add_job(plain_job(b, "fp32", 16, 120))
    bad = make_job(b.rng, 3, 0b011, 32, "fp32", 60)
    fill_operands(bad, b.rng)
    place(bad, b.layout)
    corrupt(bad, "format")
    bad.fail(jb.CAUSE_DESC, jb.FIELD_FORMAT, "untouched")
    b.add_job(bad)
    last = b.add_job(plain_job(b, "int8", 17, 120))
    b.random_mem_cfg()
    # Waiting for INIT: the abort comes long before the table sweep ends
    b.line("reset 4")
    b.start_ring()
    b.csr_wr(CSR_RING_HEAD, 1)
    b.csr_rd(CSR_STATUS, 0, STATUS_INIT)
    b.line("abort")
    b.csr_rd(CSR_IRQ_STATUS, 0, 0x3)
    b.line("wait_done %d" % max_cycles([first], b.cfg))
    b.csr_rd(CSR_RING_TAIL, 1, 0x3F)
    b.csr_rd(CSR_IRQ_STATUS, 0x1, 0x3)
    b.csr_rd(CSR_ERR_CAUSE, 0)
    b.csr_wr(CSR_IRQ_STATUS, 0x3)
    # Waiting for ENABLE: ABORT written alone
    b.csr_wr(CSR_CTRL, 0)
    b.csr_wr(CSR_RING_HEAD, 2)
    b.csr_wr(CSR_CTRL, CTRL_ABORT)
    b.line("wait 500")
    b.csr_rd(CSR_RING_TAIL, 1, 0x3F)
    b.csr_rd(CSR_IRQ_STATUS, 0, 0x3)
    b.csr_rd(CSR_STATUS, STATUS_INIT, 0x7)
    b.csr_wr(CSR_CTRL, CTRL_ENABLE)
    b.expect_error(jb.CAUSE_DESC, jb.FIELD_FORMAT, [bad], err_addr=bad.desc_addr, tail=2)
    # Waiting for RESUME: the halted ring keeps its cause and raises nothing
    b.csr_wr(CSR_RING_HEAD, 3)
    b.line("abort")
    b.line("wait 500")
    b.csr_rd(CSR_STATUS, STATUS_HALTED | (jb.CAUSE_DESC << 4), 0xF3)
    b.csr_rd(CSR_ERR_CAUSE, jb.CAUSE_DESC | (jb.FIELD_FORMAT << 8), 0xFF0F)
    b.csr_rd(CSR_RING_TAIL, 2, 0x3F)
    b.csr_rd(CSR_IRQ_STATUS, 0, 0x3)
    b.resume()
    b.line("wait_done %d" % max_cycles([last], b.cfg))
    b.csr_rd(CSR_STATUS, STATUS_INIT | (jb.CAUSE_DESC << 4), 0xF7)
    b.csr_rd(CSR_IRQ_STATUS, 0x1, 0x3)
    b.csr_rd(CSR_ERR_CAUSE, 0)
    b.read_counters(last)
    b.finish()


def case_status_write_after_cause(b):
    """A row read fails, then the status write that carries it fails too.

    The failed status write replaces the first cause with WRERR, detail 5,
    and leaves the STATUS word unwritten.
    """
    b.new_ring()
    bad = build_job(b, 3, 0b001, 32, "fp32", 200)
    bad.fail(jb.CAUSE_WRERR, 5)
    bad.status_values = [bad.status_init]
    b.add_job(bad)
    good = b.add_job(plain_job(b, "int8", 20, 120))
    key = bad.ckeys()[bad.nnz // 2]
    low = bad.b_addr(key)
    status_line = bad.desc_addr
    b.random_mem_cfg()
    b.start_ring()
    b.line("err_rd %016x %016x 2" % (low, low + LINE_BYTES))
    b.line("err_wr %016x %016x 2" % (status_line, status_line + LINE_BYTES))
    b.csr_wr(CSR_RING_HEAD, 2)
    b.expect_error(jb.CAUSE_WRERR, 5, [bad], err_addr=bad.desc_addr, resp=2, tail=1)
    b.line("err_clear")
    b.resume()
    b.line("wait_done %d" % max_cycles([good], b.cfg))
    b.csr_rd(CSR_STATUS, STATUS_INIT | (jb.CAUSE_WRERR << 4), 0xF7)
    b.read_counters(good)
    b.finish()


def case_reset_during_init(b):
    """A job fills the key and tag tables, then two resets, the second during
    the table sweep, and a job on the same keys with other B data, k and format.
    """
    extents = [10, 12, 9]
    nnz = 300
    idx = np.stack([b.rng.integers(0, e, nnz) for e in extents], 1)
    first = build_job(b, 3, 0b010, 128, "fp32", nnz, extents=extents, idx=idx)
    second = build_job(b, 3, 0b010, 20, "bf16", nnz, extents=extents, idx=idx[b.rng.permutation(nnz)])
    b.new_ring()
    b.new_ring("second", high=True)
    b.add_job(first)
    b.add_job(second, ring="second")
    b.random_mem_cfg()
    b.start_ring()
    b.csr_wr(CSR_RING_HEAD, 1)
    b.line("wait_done %d" % max_cycles([first], b.cfg))
    b.csr_rd(CSR_IRQ_STATUS, 0x1, 0x3)
    # Reset with the interrupt raised, so o_irq must fall with it
    b.line("reset 8")
    b.csr_rd(CSR_ID, 0x44534B54)
    b.csr_rd(CSR_IRQ_STATUS, 0, 0x3)
    b.csr_rd(CSR_IRQ_ENABLE, 0, 0x3)
    b.line("wait 1000")
    b.csr_rd(CSR_STATUS, 0, STATUS_INIT)
    b.line("reset 2")
    b.csr_rd(CSR_STATUS, 0, 0x7)
    b.start_ring("second")
    b.csr_rd(CSR_STATUS, 0, STATUS_INIT)
    b.run_jobs(1, [second])
    b.read_counters(second)
    b.finish()


def case_enable_cleared(b):
    """ENABLE cleared during a job: the job finishes and no descriptor follows."""
    jobs = [plain_job(b, fmt, k, 200) for fmt, k in (("fp16", 48), ("fp32", 20), ("e4m3", 65))]
    b.new_ring()
    for job in jobs:
        b.add_job(job)
    b.random_mem_cfg()
    b.start_ring()
    b.csr_wr(CSR_RING_HEAD, 3)
    b.line("wait_rd %016x %016x 1 %d" % (jobs[0].b_base, jobs[0].b_end(), max_cycles(jobs[:1], b.cfg)))
    b.csr_wr(CSR_CTRL, 0)
    b.line("wait_irq %d" % max_cycles(jobs[:1], b.cfg))
    b.line("wait 3000")
    b.csr_rd(CSR_RING_TAIL, 1, 0x3F)
    b.csr_rd(CSR_STATUS, STATUS_INIT, 0x7)
    b.csr_rd(CSR_IRQ_STATUS, 0x1, 0x3)
    b.csr_wr(CSR_IRQ_STATUS, 0x3)
    b.csr_wr(CSR_CTRL, CTRL_ENABLE)
    b.line("wait_done %d" % max_cycles(jobs[1:], b.cfg))
    b.csr_rd(CSR_RING_TAIL, 3, 0x3F)
    b.csr_rd(CSR_IRQ_STATUS, 0x1, 0x3)
    b.read_counters(jobs[-1])
    b.finish()


def case_status_write_after_abort(b):
    """ABORT during compute, then the status write that carries it fails."""
    b.new_ring()
    bad = build_job(b, 4, 0b0011, 128, "fp32", 600)
    bad.fail(jb.CAUSE_WRERR, 5)
    bad.status_values = [bad.status_init]
    b.add_job(bad)
    good = b.add_job(plain_job(b, "bf16", 128, 150))
    b.mem_cfg(50, 150, 1, 10, 1)
    b.start_ring()
    wait_init(b)
    b.line("err_wr %016x %016x 2" % (bad.desc_addr, bad.desc_addr + LINE_BYTES))
    b.csr_wr(CSR_RING_HEAD, 2)
    b.line("wait_rd %016x %016x 1 %d" % (bad.b_base, bad.b_end(), max_cycles([bad], b.cfg)))
    b.line("abort")
    b.expect_error(jb.CAUSE_WRERR, 5, [bad], err_addr=bad.desc_addr, resp=2, tail=1)
    b.line("err_clear")
    b.resume()
    b.line("wait_done %d" % max_cycles([good], b.cfg))
    b.csr_rd(CSR_STATUS, STATUS_INIT | (jb.CAUSE_WRERR << 4), 0xF7)
    b.read_counters(good)
    b.finish()


def case_abort_after_error(b):
    """ABORT shortly after a row-read SLVERR: the job keeps its own cause."""
    b.new_ring()
    bad = build_job(b, 3, 0b001, 32, "fp32", 200)
    bad.fail(jb.CAUSE_RDERR, 2)
    b.add_job(bad)
    good = b.add_job(plain_job(b, "fp16", 24, 120))
    key = bad.ckeys()[bad.nnz // 2]
    low = bad.b_addr(key)
    b.mem_cfg(20, 80, 1, 10, 1)
    b.start_ring()
    ring_low = b.rings["ring"]["base"]
    b.line("arm error %016x %016x" % (ring_low, ring_low + 64 * jb.DESC_BYTES))
    b.line("err_rd %016x %016x 2" % (low, low + LINE_BYTES))
    b.csr_wr(CSR_RING_HEAD, 2)
    b.line("wait_trigger 20 %d" % max_cycles([bad], b.cfg))
    b.line("abort")
    b.expect_error(jb.CAUSE_RDERR, 2, [bad], resp=2, tail=1,
                   addr_window=(low - 64 * LINE_BYTES, low + LINE_BYTES))
    b.line("err_clear")
    b.resume()
    b.line("wait_done %d" % max_cycles([good], b.cfg))
    b.csr_rd(CSR_STATUS, STATUS_INIT | (jb.CAUSE_RDERR << 4), 0xF7)
    b.read_counters(good)
    b.finish()


def case_repeat_distances(b):
    """Output and contraction keys that recur at every distance from 1 to 8 nonzeros.

    A key that missed an insert still in flight would get a second id, which
    shows as WIN_KEYS above the model or as more merges than window rows.
    """
    okeys = []
    ckeys = []
    next_row = 0
    next_key = 0
    for _ in range(6):
        for distance in range(1, 9):
            rows = next_row + np.arange(distance)
            keys = next_key + np.arange(distance)
            next_row += distance
            next_key += distance
            for _ in range(3):
                okeys.append(rows)
                ckeys.append(keys[::-1])
    okeys = np.concatenate(okeys)
    ckeys = np.concatenate(ckeys)
    extents = [-(-next_row // 16), next_key, 16]
    idx = sequence_idx(3, extents, ckeys, okeys, 0b010)
    job = build_job(b, 3, 0b010, 16, "fp32", len(okeys), extents=extents, idx=idx)
    single_run(b, [job])


# -----------------------------------------------------------------------------
# Registry of the cases above
# -----------------------------------------------------------------------------
# name: (build, product CI, two-cluster CI, group, note)
def case_heavy_row_per_window(windows):
    """Full windows at k = 128, each with one new row of about 600 nonzeros.

    The rest of each window is spread over light rows drawn from a shared
    pool, so some of them carry from window to window. One cluster holds the
    heavy row and the others finish the window early, which is the idle time
    that the window deadline must not lengthen.
    """
    def build(b):
        k = 128
        window = b.cfg.window_nnz
        heavy_nnz = 600 * window // 2048
        light = c_rows_window(b.cfg, k) * 3 // 4
        pool = 4 * light
        key_extent = 256
        okeys = []
        for number in range(windows):
            heavy_row = pool + number
            light_rows = b.rng.choice(pool, light, replace=False)
            extra = b.rng.choice(light_rows, window - heavy_nnz - light)
            body = np.concatenate([np.full(heavy_nnz, heavy_row), light_rows, extra])
            okeys.append(b.rng.permutation(body))
        okeys = np.concatenate(okeys)
        ckeys = b.rng.integers(0, key_extent, len(okeys))
        extents = [-(-(pool + windows) // 16), key_extent, 16]
        idx = sequence_idx(3, extents, ckeys, okeys, 0b010)
        job = build_job(b, 3, 0b010, k, "fp32", len(okeys), extents=extents, idx=idx)
        resident.check_windows(b, job, windows, wm.CLOSE_NNZ)
        b.new_ring()
        b.add_job(job)
        b.mem_cfg(200, 200, 1, 0, 0)
        b.start_ring()
        b.run_jobs(1, [job])
        b.read_counters(job)
        b.finish()
    return build


REVIEW_CASES = {
    "rows_one_nnz_k1": (case_single_nonzero_rows("fp32", 1, 4), False, True, "window",
                        "four full windows of one-nonzero rows at k = 1"),
    "rows_one_nnz_k16": (case_single_nonzero_rows("fp32", 16, 4), False, True, "window",
                         "four full windows of one-nonzero rows at k = 16"),
    "rows_light_k128": (case_light_rows(128, 5, 3), True, True, "window",
                        "C-row-level windows of light rows, 1.5 nonzeros per row, k = 128"),
    "hot_rows_k128": (case_hot_rows(6), False, True, "window",
                      "four hot rows recurring beside new light rows, k = 128 (traced)"),
    "long_short_k128": (case_long_short(128), False, True, "window",
                        "full, long and short windows in turn, the last short (traced)"),
    "onerow_window_nnz_k16": (case_one_row_full("fp32", 16, 0), True, True, "corner",
                              "WINDOW_NNZ nonzeros on one output row"),
    "onerow_window_nnz_bf16_k20": (case_one_row_full("bf16", 20, 700), False, True, "corner",
                                   "one output row over a full window and the next"),
    "rows_one_nnz_int8_k1": (case_single_nonzero_rows("int8", 1, 3), False, False, "window",
                             "three full windows of one-nonzero rows, INT8 at k = 1"),
    "rows_one_nnz_bf16_k16": (case_single_nonzero_rows("bf16", 16, 3), False, False, "window",
                              "three full windows of one-nonzero rows, BF16 at k = 16"),
    "hot_rows_k128_slowmem": (slow_memory(case_hot_rows(6)), False, False, "window",
                              "hot_rows_k128 behind a slow, congested memory (traced)"),
    "long_short_k128_slowmem": (slow_memory(case_long_short(128)), False, False, "window",
                                "long_short_k128 behind a slow, congested memory (traced)"),
    "onerow_window_nnz_int8_k512": (case_one_row_full("int8", 512, 5, 400), False, False, "corner",
                                    "WINDOW_NNZ + 5 INT8 nonzeros on one row at k = 512"),
    "win_ctrl_levels": (case_win_ctrl_levels, True, True, "window",
                        "WIN_CTRL written during jobs, levels 2, 0, 9 and 4"),
    "win_ctrl_level8": (case_win_ctrl_level(8), False, False, "window",
                        "C_LEVEL 8 at k = 512, then a job at the reset level"),
    "win_ctrl_level0": (case_win_ctrl_level(0), False, False, "window",
                        "C_LEVEL 0 (acts as 8) at k = 512, then a job at the reset level"),
    "win_ctrl_level1": (case_win_ctrl_level(1), False, False, "window",
                        "C_LEVEL 1 at k = 512, then a job at the reset level"),
    "win_ctrl_level8_k128": (case_win_ctrl_level(8, 128), False, False, "window",
                             "C_LEVEL 8 at k = 128, then a job at the reset level"),
    "win_ctrl_level4": (case_win_ctrl_level(4), False, False, "window",
                        "C_LEVEL 4 written at k = 512, then a job at the reset level"),
    "win_ctrl_level5": (case_win_ctrl_level(5), False, False, "window",
                        "C_LEVEL 5 at k = 512, then a job at the reset level"),
    "win_ctrl_level6": (case_win_ctrl_level(6), False, False, "window",
                        "C_LEVEL 6 at k = 512, then a job at the reset level"),
    "win_ctrl_level7": (case_win_ctrl_level(7), False, False, "window",
                        "C_LEVEL 7 at k = 512, then a job at the reset level"),
    "abort_win_ctrl_level8": (case_abort_level8, False, False, "error",
                              "abort 20,000 cycles into a C_LEVEL 8 job at k = 512"),
    "ring_head_moves": (case_ring_head_moves, True, False, "ring",
                        "RING_HEAD written forward and back during jobs"),
    "zero_nnz_rules": (case_zero_nnz_rules, True, False, "ring",
                       "zero-nonzero jobs touch no array, B or C, and are still checked"),
    "status_after_responses": (case_status_after_responses, True, True, "ring",
                               "late write responses hold back status, tail and interrupt"),
    "abort_desc_read": (case_abort_descriptor_read, True, False, "error",
                        "abort while the descriptor read is outstanding"),
    "abort_no_job": (case_abort_without_job, True, False, "error",
                     "abort waiting for INIT, ENABLE and RESUME has no effect"),
    "wrerr_status_after_rderr": (case_status_write_after_cause, True, False, "error",
                                 "failed status write replaces a row-read cause"),
    "enable_cleared_mid_job": (case_enable_cleared, True, False, "ring",
                               "ENABLE cleared during a job, then set again"),
    "wrerr_status_after_abort": (case_status_write_after_abort, True, False, "error",
                                 "failed status write replaces an abort"),
    "abort_after_rderr": (case_abort_after_error, True, False, "error",
                          "abort while a job ends on a row-read error"),
    "keys_repeat_distance": (case_repeat_distances, True, True, "window",
                             "keys recurring at distances 1 to 8 nonzeros"),
    "reset_during_init": (case_reset_during_init, True, True, "reset",
                          "reset after a job and again during the table sweep, same keys"),
    "heavy_row_window_k128": (case_heavy_row_per_window(8), False, False, "window",
                              "one row of about 600 nonzeros in each of eight full windows, "
                              "200-cycle memory"),
}


def review_cases():
    """(name, build, product CI, two-cluster CI, group, note) of the cases above."""
    return [(name,) + entry for name, entry in REVIEW_CASES.items()]
