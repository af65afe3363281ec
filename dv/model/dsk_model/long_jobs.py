# =============================================================================
# long_jobs.py : long jobs at high C-row levels and wide key lists
# =============================================================================

import numpy as np

from . import formats as fm
from . import job as jb
from . import traffic as tm
from .build import (CSR_CNT_BASE, CSR_CTRL, CSR_ID, CSR_IRQ_STATUS, CSR_RING_HEAD,
                    CSR_RING_TAIL, CSR_STATUS, CSR_WIN_CTRL, COUNTERS, STATUS_INIT,
                    effective_level, job_windows, max_cycles)
from .memory import LINE_BYTES
from .window import CLOSE_BCAP, CLOSE_CCAP, CLOSE_NNZ

TRACED_ROWS = 24
KEY_W = 48
KEY_MASK = (1 << KEY_W) - 1
WAYS = 4

# Memory behind which drains queue: long latency, half the cycles withheld,
# reordered read data
SLOW_MEMORY = (200, 400, 1, 50, 1)
# Moderate memory for the release cases, so the job reaches its later windows soon
RELEASE_MEMORY = (20, 90, 1, 10, 1)

STOP_CYCLES = 2000
LANE_SAMPLE = STOP_CYCLES + 100
LANE_BUSY_LO = CSR_CNT_BASE + 8 * COUNTERS.index("LANE_BUSY")
STOP_WAIT = 400000


# -----------------------------------------------------------------------------
# Window hash sets
# -----------------------------------------------------------------------------
def fold(value, bits):
    result = 0
    value &= KEY_MASK
    while value:
        result ^= value & ((1 << bits) - 1)
        value >>= bits
    return result


def window_sets(key, bits):
    """Set indices of a key in the two sub-tables of a window key table."""
    rotated = ((key << 5) | (key >> (KEY_W - 5))) & KEY_MASK
    return fold(key, bits), fold(rotated ^ (key >> 3), bits)


def hash_close(keys, window_nnz):
    """True when a key of the list finds both of its sets full.

    The tables of a window are d-left with two sub-tables of window_nnz / 4
    sets of four ways, and a new key goes to the set with fewer live ways,
    sub-table 0 on a tie. A window that closes on a full set would differ
    from the model, so every case asserts that none does.
    """
    bits = (window_nnz // 4).bit_length() - 1
    live = [dict(), dict()]
    for key in keys:
        first, second = window_sets(int(key), bits)
        count0 = live[0].get(first, 0)
        count1 = live[1].get(second, 0)
        if count0 >= WAYS and count1 >= WAYS:
            return True
        if count0 <= count1:
            live[0][first] = count0 + 1
        else:
            live[1][second] = count1 + 1
    return False


def check_level_windows(b, job, count, cause):
    windows = job_windows(job, b.cfg)
    assert len(windows) == count, (len(windows), count)
    assert all(cause in w.causes for w in windows[:-1]), [w.causes for w in windows]
    for window in windows:
        assert not hash_close(window.key_keys, b.cfg.window_nnz), window.number
        assert not hash_close(window.row_keys, b.cfg.window_nnz), window.number
    return windows


def scatter(b, order, cmask, extents, rows, keys, row_count, key_count):
    """Indices of row and key numbers under random labels within the extents."""
    from .cases import sequence_idx
    cmodes, fmodes = jb.mode_sets(order, cmask)
    p_c = jb.extent_product(extents, cmodes)
    p_f = jb.extent_product(extents, fmodes)
    row_label = b.rng.permutation(p_f)[:row_count]
    key_label = b.rng.permutation(p_c)[:key_count]
    return sequence_idx(order, extents, key_label[np.asarray(keys)],
                        row_label[np.asarray(rows)], cmask)


def move_bounds(b, job):
    """C_MOVE bounds: no move is required, and each window holds at most one
    partial per row that an earlier window held."""
    windows = job_windows(job, b.cfg)
    seen = set()
    upper = 0
    for window in windows:
        upper += sum(1 for okey in window.row_keys if okey in seen)
        seen.update(window.row_keys)
    b.move_check = {"required": 0, "exact_job": False, "upper": upper, "model_moves": 0,
                    "exact_moves": 0, "exact_windows": 0, "settled_moves": 0,
                    "windows": len(windows), "model_evictions": 0, "registers_change": False}


def counter_rd(b, name, value):
    index = COUNTERS.index(name)
    b.csr_rd(CSR_CNT_BASE + 8 * index, value & 0xFFFFFFFF)
    b.csr_rd(CSR_CNT_BASE + 8 * index + 4, value >> 32)


def expect_window_counters(b, job, disjoint_keys):
    """Window and B-row counters of a finished job that the model fixes exactly.

    With every key in one window only, each window fetches each of its keys
    once, so B_ROWS equals WIN_KEYS and the job's distinct keys.
    """
    windows = job_windows(job, b.cfg)
    counter_rd(b, "CLOSE_HASH", 0)
    counter_rd(b, "WINDOWS", len(windows))
    key_sum = sum(w.keys for w in windows)
    counter_rd(b, "WIN_KEYS", key_sum)
    for name, cause in (("CLOSE_NNZ", CLOSE_NNZ), ("CLOSE_BCAP", CLOSE_BCAP),
                        ("CLOSE_CCAP", CLOSE_CCAP)):
        sure = sum(1 for w in windows if w.causes == (cause,))
        maybe = sum(1 for w in windows if cause in w.causes)
        if sure == maybe:
            counter_rd(b, name, sure)
    if disjoint_keys:
        counter_rd(b, "B_ROWS", key_sum)
        counter_rd(b, "B_LINES", key_sum * b.cfg.b_lines(job.k, job.fmt.nbytes))
    if job.fmt.prod_log2 == 0:
        counter_rd(b, "LANE_BUSY", job.nnz * job.k)


# -----------------------------------------------------------------------------
# Long jobs at a high C-row level
# -----------------------------------------------------------------------------
def level_stream(b, k, c_level, windows, shift=0.25, own=0.85, keys_per_group=4,
                 fresh_keys=False):
    """Row and key numbers of windows that close exactly at the C-row level.

    Half of each window's rows recur in every window, a quarter alternate
    between two sets, so they come back two windows later as resident rows
    or after an eviction, and the rest are new in each window. Every window
    opens on a new row, which closes the window before on C rows. Keys form
    one group per cluster, and each window moves a share of the recurring
    rows to another group, which gives the partitioner moves to make. With
    fresh_keys every window takes its groups from keys of its own, so each
    window fetches all of its B rows.
    """
    cfg = b.cfg
    rng = b.rng
    clusters = cfg.n_clusters
    level = clusters * tm.c_rows_level(cfg, k, effective_level(c_level))
    steady = level // 2
    alternate = level // 4
    fresh = level - steady - alternate
    assert fresh >= 1
    degree_max = max(2, min(4, (cfg.window_nnz - 1) // level))
    steady_rows = np.arange(steady)
    sets = [steady + np.arange(alternate), steady + alternate + np.arange(alternate)]
    next_row = steady + 2 * alternate
    groups = steady_rows % clusters
    group_keys = clusters * keys_per_group
    key_count = group_keys * (windows if fresh_keys else 1)
    okeys = []
    ckeys = []
    for number in range(windows):
        if number:
            for position in rng.permutation(steady)[:int(round(shift * steady))]:
                groups[position] = (groups[position] + 1 + rng.integers(0, clusters - 1)) % clusters
        new = next_row + np.arange(fresh)
        next_row += fresh
        members = np.concatenate([steady_rows, sets[number % 2], new])
        group_of = np.concatenate([groups, rng.integers(0, clusters, alternate + fresh)])
        base = number * group_keys if fresh_keys else 0
        rows = []
        picks = []
        for row, group in zip(members, group_of):
            degree = int(rng.integers(1, degree_max + 1))
            for _ in range(degree):
                if rng.random() < own:
                    key = base + group * keys_per_group + int(rng.integers(0, keys_per_group))
                else:
                    key = base + int(rng.integers(0, group_keys))
                rows.append(int(row))
                picks.append(key)
        order = rng.permutation(len(rows))
        rows = np.asarray(rows)[order]
        picks = np.asarray(picks)[order]
        # A new row first, so the window before closes on C rows here
        lead = int(np.flatnonzero(rows == new[0])[0])
        rows[[0, lead]] = rows[[lead, 0]]
        picks[[0, lead]] = picks[[lead, 0]]
        assert len(rows) < cfg.window_nnz
        okeys.append(rows)
        ckeys.append(picks)
    traced = list(steady_rows[:TRACED_ROWS // 2]) + list(sets[0][:TRACED_ROWS // 4]) \
        + list(range(steady + 2 * alternate, steady + 2 * alternate + TRACED_ROWS // 4))
    return np.concatenate(okeys), np.concatenate(ckeys), next_row, key_count, traced


def level_job(b, fmt, k, c_level, windows, **options):
    from .cases import build_job
    rows, keys, row_count, key_count, traced = level_stream(b, k, c_level, windows, **options)
    order, cmask = 3, 0b010
    extents = [-(-row_count // 8) + 1, key_count + 5, 8]
    idx = scatter(b, order, cmask, extents, rows, keys, row_count, key_count)
    job = build_job(b, order, cmask, k, fmt, len(rows), extents=extents, idx=idx,
                    c_pad=int(b.rng.integers(0, 2)))
    job.c_level = c_level
    check_level_windows(b, job, windows, CLOSE_CCAP)
    # Traced rows by their output keys, in the order of the stream's numbers
    okeys = job.okeys()
    first_of = {}
    for position, row in enumerate(rows.tolist()):
        first_of.setdefault(row, position)
    traced_keys = [int(okeys[first_of[row]]) for row in traced if row in first_of]
    return job, traced_keys


def case_level(fmt, k, c_level, windows, memory=None, write_delay=0, **options):
    """One long job at a C_LEVEL above 4, every merge of 24 rows traced.

    With write_delay every C write response comes that many cycles late, so
    the merges of a row, each waiting for the response of the one before,
    and the drains behind them back up.
    """
    def build(b):
        job, traced = level_job(b, fmt, k, c_level, windows, **options)
        b.new_ring()
        b.add_job(job)
        b.csr_wr(CSR_WIN_CTRL, c_level)
        b.csr_rd(CSR_WIN_CTRL, c_level, 0xF)
        if memory is None:
            b.random_mem_cfg()
        else:
            b.mem_cfg(*memory)
        if write_delay:
            b.line("wr_delay %016x %016x %d" % (job.c_base, job.c_end(), write_delay))
        b.trace_order(job, traced)
        b.start_ring()
        b.run_jobs(1, [job])
        b.read_counters(job)
        move_bounds(b, job)
        b.finish()
    return build


def case_zipf_level(tensor, c_level, nnz):
    """A reduced throughput tensor at a high C_LEVEL, random memory.

    Rows and keys follow the Zipf indices of the tensor, so windows close
    on C rows at irregular sizes and hot rows recur in most windows while
    cold rows are evicted. The hash sets are not replayed here, and a
    window that closes on one leaves the window counters uncompared
    (section 4, decision 5 of the test plan).
    """
    def build(b):
        from .cases import fill_operands, place, scaled, zipf_job
        job = zipf_job(b.rng, tensor, scaled(b.cfg, nnz), cin=True)
        fill_operands(job, b.rng, sample_rows=16)
        place(job, b.layout)
        job.c_level = c_level
        b.new_ring()
        b.add_job(job)
        b.csr_wr(CSR_WIN_CTRL, c_level)
        b.random_mem_cfg()
        b.start_ring()
        b.run_jobs(1, [job])
        b.read_counters(job)
        move_bounds(b, job)
        b.finish()
    return build


# -----------------------------------------------------------------------------
# Wide key lists
# -----------------------------------------------------------------------------
def wide_stream(b, windows, key_share, row_share, fresh_rows):
    """Full windows in which most nonzeros have a key of their own.

    Every window holds key_share x WINDOW_NNZ distinct keys, none of which
    occurs in another window, and about row_share x WINDOW_NNZ rows of one
    to three nonzeros. With fresh_rows the rows of a window are new too, so
    every row merges exactly once; otherwise they are drawn from a pool of
    three windows of rows and recur.
    """
    rng = b.rng
    size = b.cfg.window_nnz
    key_count = int(key_share * size)
    row_count = int(row_share * size)
    pool = 3 * row_count
    okeys = []
    ckeys = []
    for number in range(windows):
        own = number * key_count + rng.permutation(key_count)
        keys = np.concatenate([own, rng.choice(own, size - key_count)])
        if fresh_rows:
            chosen = number * row_count + rng.permutation(row_count)
        else:
            chosen = rng.permutation(pool)[:row_count]
        rows = np.concatenate([chosen, rng.choice(chosen, size - row_count)])
        okeys.append(rng.permutation(rows))
        ckeys.append(rng.permutation(keys))
    total_rows = windows * row_count if fresh_rows else pool
    return np.concatenate(okeys), np.concatenate(ckeys), total_rows, windows * key_count


def wide_job(b, fmt, k, windows, key_share=0.9, row_share=0.6, fresh_rows=False):
    from .cases import build_job
    rows, keys, row_count, key_count = wide_stream(b, windows, key_share, row_share, fresh_rows)
    order, cmask = 4, 0b0110
    extents = [-(-row_count // 16) + 1, -(-key_count // 64) + 1, 64, 16]
    idx = scatter(b, order, cmask, extents, rows, keys, row_count, key_count)
    job = build_job(b, order, cmask, k, fmt, len(rows), extents=extents, idx=idx)
    check_level_windows(b, job, windows, CLOSE_NNZ)
    return job


def bcap_job(b, fmt, k, windows):
    """Windows that close on B-row capacity: each holds exactly as many keys
    as fit, the next one opens on a new key, and no key or row recurs."""
    from .cases import build_job, c_rows_window
    rng = b.rng
    cfg = b.cfg
    cap = cfg.b_rows_cap(k, fm.fmt_of(fmt).nbytes)
    extra = min(cap, cfg.window_nnz - 1 - cap)
    # Fewer rows than the C-row level, so no window closes on C rows as well
    row_count = min(cap // 2, c_rows_window(cfg, k) - 1)
    okeys = []
    ckeys = []
    for number in range(windows):
        own = number * cap + rng.permutation(cap)
        keys = np.concatenate([own[:1], rng.permutation(
            np.concatenate([own[1:], rng.choice(own, extra)]))])
        okeys.append(number * row_count + rng.integers(0, row_count, len(keys)))
        ckeys.append(keys)
    okeys = np.concatenate(okeys)
    ckeys = np.concatenate(ckeys)
    total_rows = windows * row_count
    order, cmask = 3, 0b001
    extents = [windows * cap + 3, -(-total_rows // 16) + 1, 16]
    idx = scatter(b, order, cmask, extents, okeys, ckeys, total_rows, windows * cap)
    job = build_job(b, order, cmask, k, fmt, len(okeys), extents=extents, idx=idx)
    check_level_windows(b, job, windows, CLOSE_BCAP)
    return job


def case_wide(fmt, k, windows, memory=None, **options):
    """One job of full windows whose key lists are longer than their walks."""
    def build(b):
        job = wide_job(b, fmt, k, windows, **options)
        b.new_ring()
        b.add_job(job)
        if memory is None:
            b.random_mem_cfg()
        else:
            b.mem_cfg(*memory)
        b.start_ring()
        b.run_jobs(1, [job])
        expect_window_counters(b, job, True)
        b.read_counters(job)
        b.finish()
    return build


def case_wide_ring(b):
    """Wide-key jobs at k = 1 and 16 between jobs at k = 512 whose windows
    close on B-row capacity, so each job starts on a row cache that the job
    before filled with rows of another size."""
    specs = [("fp32", 16, "wide"), ("fp32", 512, "bcap"), ("int8", 1, "wide"),
             ("bf16", 512, "bcap"), ("bf16", 16, "wide")]
    jobs = []
    for fmt, k, kind in specs:
        if kind == "wide":
            jobs.append(wide_job(b, fmt, k, 3, fresh_rows=True))
        else:
            jobs.append(bcap_job(b, fmt, k, 4))
    b.new_ring()
    for job in jobs:
        b.add_job(job)
    b.random_mem_cfg()
    b.start_ring()
    for number, job in enumerate(jobs):
        b.csr_wr(CSR_RING_HEAD, number + 1)
        b.line("wait_done %d" % max_cycles([job], b.cfg))
        b.csr_rd(CSR_RING_TAIL, number + 1, 0x3F)
        b.csr_rd(CSR_STATUS, STATUS_INIT, 0xF7)
        if number + 1 < len(jobs):
            expect_window_counters(b, job, True)
    b.csr_rd(CSR_IRQ_STATUS, 0x1, 0x3)
    expect_window_counters(b, jobs[-1], True)
    b.read_counters(jobs[-1])
    b.finish()


# -----------------------------------------------------------------------------
# Error, abort and reset while a window is released and the next one fills
# -----------------------------------------------------------------------------
RELEASE_WINDOW = 2


def release_point(b, job, window=RELEASE_WINDOW):
    """B line fetched for the last key of a window.

    Keys enter the row cache in key-id order and every key of these jobs is
    new to its window, so the fetch of the window's last key comes as its
    key list ends, which is when dsk_sched releases the buffer. The buffer
    is then refilled by the window two later while the next one computes.
    """
    windows = job_windows(job, b.cfg)
    last_key = windows[window].key_keys[-1]
    low = job.b_addr(last_key)
    return low, low + LINE_BYTES


def release_setup(b):
    from .cases import plain_job, wait_init
    b.new_ring()
    job = wide_job(b, "fp32", 16, RELEASE_WINDOW + 4)
    b.add_job(job)
    good = b.add_job(plain_job(b, "bf16", 20, 150))
    b.mem_cfg(*RELEASE_MEMORY)
    b.start_ring()
    wait_init(b)
    ring = b.rings["ring"]["base"]
    return job, good, (ring, ring + 64 * jb.DESC_BYTES)


def measure_stop(b):
    b.line("wait_trigger %d %d" % (LANE_SAMPLE, STOP_WAIT))
    b.line("snap %03x" % LANE_BUSY_LO)
    b.line("expect_stop %d %d" % (STOP_CYCLES, STOP_WAIT))
    b.line("snap_same %03x" % LANE_BUSY_LO)


def next_job(b, good):
    b.line("err_clear")
    b.resume()
    b.line("wait_done %d" % max_cycles([good], b.cfg))
    b.csr_rd(CSR_STATUS, STATUS_INIT, 0x7)
    b.read_counters(good)
    b.finish()


def case_release_slverr(b):
    job, good, ring = release_setup(b)
    low, high = release_point(b, job)
    job.fail(jb.CAUSE_RDERR, 2)
    b.line("arm error %016x %016x" % ring)
    b.line("err_rd %016x %016x 2" % (low, high))
    b.csr_wr(CSR_RING_HEAD, 2)
    b.line("wait_rd %016x %016x 1 %d" % (low, high, max_cycles([job], b.cfg)))
    b.line("expect_armed")
    measure_stop(b)
    b.expect_error(jb.CAUSE_RDERR, 2, [job], resp=2, tail=1,
                   addr_window=(low - 64 * LINE_BYTES, high))
    next_job(b, good)


def case_release_abort(b):
    job, good, ring = release_setup(b)
    low, high = release_point(b, job)
    job.fail(jb.CAUSE_ABORT, 0)
    b.line("arm abort %016x %016x" % ring)
    b.csr_wr(CSR_RING_HEAD, 2)
    b.line("wait_rd %016x %016x 1 %d" % (low, high, max_cycles([job], b.cfg)))
    b.line("abort")
    measure_stop(b)
    b.expect_error(jb.CAUSE_ABORT, 0, [job], err_addr=0, tail=1)
    next_job(b, good)


def case_release_reset(b):
    from .cases import plain_job, wait_init
    b.new_ring()
    b.new_ring("second", high=True)
    job = wide_job(b, "fp32", 16, RELEASE_WINDOW + 4)
    job.c_check = "loose"
    job.status_values = [job.status_init, jb.status_done()]
    b.add_job(job)
    good = b.add_job(plain_job(b, "fp16", 33, 150), ring="second")
    b.mem_cfg(*RELEASE_MEMORY)
    b.start_ring()
    wait_init(b)
    low, high = release_point(b, job)
    b.csr_wr(CSR_RING_HEAD, 1)
    b.line("wait_rd %016x %016x 1 %d" % (low, high, max_cycles([job], b.cfg)))
    b.line("reset 16")
    # First cycle after reset
    b.csr_rd(CSR_ID, 0x44534B54)
    b.csr_rd(CSR_STATUS, 0, 0x3)
    b.csr_rd(CSR_RING_TAIL, 0, 0x3F)
    b.csr_rd(CSR_CTRL, 0, 0x7)
    b.csr_rd(CSR_IRQ_STATUS, 0, 0x3)
    b.start_ring("second")
    b.run_jobs(1, [good])
    b.read_counters(good)
    b.finish()


LEVEL_RELEASE_WINDOW = 6


def level_release_job(b):
    """Twelve windows at C_LEVEL 8, FP32, k = 512, each on keys of its own."""
    job, _ = level_job(b, "fp32", 512, 8, 12, fresh_keys=True)
    return job


def case_release_level(kind):
    """ABORT, or SLVERR on the row stream, in a long job at C_LEVEL 8 as the
    key list of window 6 ends, then a job at the reset level after RESUME."""
    def build(b):
        from .cases import plain_job, wait_init
        b.new_ring()
        job = level_release_job(b)
        b.add_job(job)
        good = b.add_job(plain_job(b, "fp32", 128, 150))
        low, high = release_point(b, job, LEVEL_RELEASE_WINDOW)
        limit = max_cycles([job], b.cfg)
        b.csr_wr(CSR_WIN_CTRL, 8)
        b.mem_cfg(*SLOW_MEMORY)
        b.start_ring()
        wait_init(b)
        ring = b.rings["ring"]["base"]
        b.line("arm %s %016x %016x" % (kind, ring, ring + 64 * jb.DESC_BYTES))
        if kind == "error":
            job.fail(jb.CAUSE_RDERR, 2)
            b.line("err_rd %016x %016x 2" % (low, high))
        else:
            job.fail(jb.CAUSE_ABORT, 0)
        b.csr_wr(CSR_RING_HEAD, 2)
        b.line("wait_rd %016x %016x 1 %d" % (low, high, limit))
        if kind == "error":
            b.line("expect_armed")
        else:
            b.line("abort")
        measure_stop(b)
        if kind == "error":
            b.expect_error(jb.CAUSE_RDERR, 2, [job], resp=2, tail=1,
                           addr_window=(low - 64 * LINE_BYTES, high))
        else:
            b.expect_error(jb.CAUSE_ABORT, 0, [job], err_addr=0, tail=1)
        b.csr_wr(CSR_WIN_CTRL, 4)
        next_job(b, good)
    return build


def case_release_reset_level(b):
    """Reset in a long job at C_LEVEL 8 as the key list of window 6 ends.

    Reset returns WIN_CTRL to 4, so the good job from the second ring runs
    at the reset level.
    """
    from .cases import plain_job, wait_init
    b.new_ring()
    b.new_ring("second", high=True)
    job = level_release_job(b)
    job.c_check = "loose"
    job.status_values = [job.status_init, jb.status_done()]
    b.add_job(job)
    good = b.add_job(plain_job(b, "int8", 128, 150), ring="second")
    low, high = release_point(b, job, LEVEL_RELEASE_WINDOW)
    b.csr_wr(CSR_WIN_CTRL, 8)
    b.mem_cfg(*SLOW_MEMORY)
    b.start_ring()
    wait_init(b)
    b.csr_wr(CSR_RING_HEAD, 1)
    b.line("wait_rd %016x %016x 1 %d" % (low, high, max_cycles([job], b.cfg)))
    b.line("reset 16")
    b.csr_rd(CSR_ID, 0x44534B54)
    b.csr_rd(CSR_STATUS, 0, 0x3)
    b.csr_rd(CSR_RING_TAIL, 0, 0x3F)
    b.csr_rd(CSR_WIN_CTRL, 4, 0xF)
    b.csr_rd(CSR_IRQ_STATUS, 0, 0x3)
    b.start_ring("second")
    b.run_jobs(1, [good])
    b.read_counters(good)
    b.finish()


# -----------------------------------------------------------------------------
# Registry entries
# -----------------------------------------------------------------------------
# name: (build, product CI, two-cluster CI, group, note)
LONG_CASES = {
    "level8_fp32_k512_w24": (case_level("fp32", 512, 8, 24), False, True, "level",
                             "24 windows at C_LEVEL 8, k = 512, recurring and moved rows"),
    "level6_int8_k256_w16": (case_level("int8", 256, 6, 16), False, False, "level",
                             "16 windows at C_LEVEL 6, INT8 at k = 256"),
    "level5_fp32_k128_slowmem_w12": (case_level("fp32", 128, 5, 12, SLOW_MEMORY), False, False,
                                     "level", "12 windows at C_LEVEL 5, k = 128, slow memory"),
    "level7_fp32_k384_slowmem_w32": (case_level("fp32", 384, 7, 32, SLOW_MEMORY), False, False,
                                     "level", "32 windows at C_LEVEL 7, k = 384, slow memory"),
    "level8_int8_k512_slowmem_w10": (case_level("int8", 512, 8, 10, SLOW_MEMORY), False, True,
                                     "level", "10 windows at C_LEVEL 8, INT8 at k = 512, "
                                     "slow memory"),
    "level8_fp32_k512_slowmem_w40": (case_level("fp32", 512, 8, 40, SLOW_MEMORY, shift=0.5),
                                     False, True, "level",
                                     "40 windows at C_LEVEL 8, k = 512, half the recurring "
                                     "rows moved per window, slow memory"),
    "level8_fp32_k128_w16": (case_level("fp32", 128, 8, 16), False, False, "level",
                             "16 windows at C_LEVEL 8, k = 128"),
    "level15_fp32_k256_w20": (case_level("fp32", 256, 15, 20), False, False, "level",
                              "20 windows at C_LEVEL 15 (acts as 8), k = 256"),
    "level8_fp32_k512_wrdelay_w16": (case_level("fp32", 512, 8, 16, SLOW_MEMORY, 1500),
                                     False, False, "level",
                                     "16 windows at C_LEVEL 8, k = 512, C write responses "
                                     "1,500 cycles late"),
    "level6_int8_k128_wrdelay_w20": (case_level("int8", 128, 6, 20, None, 800), False, False,
                                     "level", "20 windows at C_LEVEL 6, INT8 at k = 128, C "
                                     "write responses 800 cycles late"),
    "level8_fp32_k64_w12": (case_level("fp32", 64, 8, 12), True, True, "level",
                            "12 windows at C_LEVEL 8, k = 64 (128 rows per cluster), rows "
                            "of one or two nonzeros"),
    "level5_fp32_k64_w12": (case_level("fp32", 64, 5, 12), False, False, "level",
                            "12 windows at C_LEVEL 5, k = 64 (80 of 128 rows per cluster), "
                            "rows of one or two nonzeros"),
    "level7_int8_k200_w20": (case_level("int8", 200, 7, 20), True, True, "level",
                             "20 windows at C_LEVEL 7, INT8 at k = 200 (34 of 39 rows per "
                             "cluster)"),
    "zipf_flat_level8_k128": (case_zipf_level("flat", 8, 24000), False, False, "level",
                              "flat Zipf tensor, 24,000 nonzeros (6,000 in two clusters) "
                              "at C_LEVEL 8"),
    "zipf_full_level6_k128": (case_zipf_level("full", 6, 24000), False, False, "level",
                              "full Zipf tensor, 24,000 nonzeros (6,000 in two clusters) "
                              "at C_LEVEL 6"),
    "keys_wide_fp32_k1_w8": (case_wide("fp32", 1, 8, key_share=1.0), False, True, "keys",
                             "8 full windows, every nonzero on a key of its own, FP32 at k = 1"),
    "keys_wide_bf16_k16_w8": (case_wide("bf16", 16, 8), False, False, "keys",
                              "8 full windows of 90% distinct keys, BF16 at k = 16"),
    "keys_wide_fp32_k16_slowmem": (case_wide("fp32", 16, 6, SLOW_MEMORY), False, False, "keys",
                                   "6 full windows of 90% distinct keys behind a slow memory"),
    "keys_wide_ring_k512": (case_wide_ring, False, False, "keys",
                            "wide-key jobs at k = 1 and 16 between B-row-capacity jobs "
                            "at k = 512"),
    "release_slverr_rd_row": (case_release_slverr, False, False, "error",
                              "row-read SLVERR as a window's key list ends"),
    "release_abort": (case_release_abort, False, False, "error",
                      "abort as a window's key list ends"),
    "release_reset": (case_release_reset, False, False, "reset",
                      "reset as a window's key list ends"),
    "release_abort_level8": (case_release_level("abort"), False, True, "error",
                             "abort in a long job at C_LEVEL 8 as a key list ends"),
    "release_slverr_rd_row_level8": (case_release_level("error"), False, False, "error",
                                     "row-read SLVERR in a long job at C_LEVEL 8 as a key "
                                     "list ends"),
    "release_reset_level8": (case_release_reset_level, False, False, "reset",
                             "reset in a long job at C_LEVEL 8 as a key list ends"),
}


def long_cases():
    """(name, build, product CI, two-cluster CI, group, note) of the cases above."""
    return [(name,) + entry for name, entry in LONG_CASES.items()]
