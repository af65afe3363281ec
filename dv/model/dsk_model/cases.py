# =============================================================================
# cases.py : top-level case matrix and directed cases
# =============================================================================

import itertools
import zlib

import numpy as np

from . import formats as fm
from . import job as jb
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
                    CSR_STATUS, CSR_VERSION, COUNTERS, CTRL_ABORT,
                    CTRL_RESUME, INIT_CYCLES, STATUS_INIT, CaseBuild,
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
    heavy = [226] * 9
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


class Case:
    def __init__(self, name, build, ci, group, note, small_ci=False):
        self.name = name
        self.build_fn = build
        self.ci = ci
        self.small_ci = small_ci
        self.group = group
        self.note = note

    def build(self, cfg=wm.PRODUCT):
        state = CaseBuild(self.name, case_seed(self.name), cfg)
        self.build_fn(state)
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
    return cases


def case_by_name(name):
    for case in registry():
        if case.name == name:
            return case
    raise KeyError(name)
