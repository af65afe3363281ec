# =============================================================================
# phases.py : errors, abort and reset at each phase of a job
# =============================================================================

import numpy as np

from . import job as jb
from .build import (CSR_CNT_BASE, CSR_CTRL, CSR_ERR_ADDR_HI, CSR_ERR_ADDR_LO,
                    CSR_ERR_CAUSE, CSR_ERR_NNZ, CSR_ID, CSR_IRQ_STATUS, CSR_RING_HEAD,
                    CSR_RING_TAIL, CSR_STATUS, STATUS_HALTED, STATUS_INIT, job_windows,
                    max_cycles)
from .memory import LINE_BYTES, line_of
from .window import CLOSE_CCAP

# Memory at full backpressure: every ready and valid of the model withheld
# in half the cycles, long latency and reordered read data
FULL_BACKPRESSURE = (150, 250, 1, 50, 1)

# Requirement: issue stops within 2,000 cycles of the cause
STOP_CYCLES = 2000

# LANE_BUSY is sampled this long after the cause. The margin over the stop
# limit covers an operation issued at the limit while it still computes.
LANE_SAMPLE = STOP_CYCLES + 100
LANE_BUSY_LO = CSR_CNT_BASE + 8 * 2

STOP_WAIT = 400000

PHASES = ["fill", "partition", "compute", "merge", "last"]

PHASE_WINDOWS = 4
PHASE_KEYS = 24

# Index and coordinate errors are placed by position. Coordinate reads run
# ahead of the windows, so these jobs are long enough that the lines of the
# late windows are still unread when compute and the first merges start.
LONG_WINDOWS = 10

# Reset in partition: values past the first nonzero of window 1 whose read
# request waits for window 0 to close, and the lines of one value burst
RESET_AHEAD_VALUES = 512
BURST_LINES = 8


# -----------------------------------------------------------------------------
# Phase job
# -----------------------------------------------------------------------------
class PhaseJob:
    """FP32 k = 128 job whose windows close on C-row capacity.

    Rows and keys of one window never occur in another, so every row merges
    exactly once and the C write beats of the job are rows x c_lines. From
    the third window on, rows of the first window are evicted while later
    windows fill, so merges overlap coordinate and row traffic.
    """

    def __init__(self, b, k=128, windows=PHASE_WINDOWS):
        from .cases import build_job, c_rows_window, sequence_idx
        rows = c_rows_window(b.cfg, k)
        self.windows = windows
        self.rows = rows * windows
        okeys = []
        ckeys = []
        self.starts = []
        for number in range(windows):
            self.starts.append(sum(len(chunk) for chunk in okeys))
            own = number * rows + b.rng.permutation(rows)
            extra = b.rng.choice(own, rows)
            okeys.append(np.concatenate([own[:1], b.rng.permutation(
                np.concatenate([own[1:], extra]))]))
            ckeys.append(number * PHASE_KEYS + b.rng.integers(0, PHASE_KEYS, 2 * rows))
        okeys = np.concatenate(okeys)
        ckeys = np.concatenate(ckeys)
        extents = [-(-self.rows // 32), windows * PHASE_KEYS, 32]
        idx = sequence_idx(3, extents, ckeys, okeys, 0b010)
        self.job = build_job(b, 3, 0b010, k, "fp32", len(okeys), extents=extents, idx=idx)
        windows = job_windows(self.job, b.cfg)
        assert len(windows) == self.windows
        assert all(w.causes == (CLOSE_CCAP,) for w in windows[:-1])
        assert [w.start for w in windows] == self.starts
        self.c_lines = b.cfg.c_lines(k)

    def coord_range(self):
        job = self.job
        return job.idx_base[0], job.val_base + job.nnz * job.fmt.nbytes

    def b_range(self):
        return self.job.b_base, self.job.b_end()

    def c_range(self):
        return self.job.c_base, self.job.c_end()

    def value_line(self, position):
        return line_of(self.job.val_base + position * self.job.fmt.nbytes)

    def index_line(self, mode, position):
        return line_of(self.job.idx_base[mode] + 4 * position)


def phase_point(b, pj, phase, read_ahead=False, settle=False):
    """Script lines that wait until the job is observably in the phase."""
    limit = max_cycles([pj.job], b.cfg)
    first = pj.index_line(0, 0)
    if phase == "fill":
        b.line("wait_beat %016x %016x 1 %d" % (first, first + LINE_BYTES, limit))
    elif phase == "partition":
        # The first nonzero of window 1 closes window 0. Its value beat
        # arrives 160 to 240 cycles before the hand-over to the partition,
        # which then takes several hundred cycles, so an abort waits longer
        # than an error, whose fault must still lie ahead of the reads.
        line = pj.value_line(pj.starts[1])
        b.line("wait_beat %016x %016x 1 %d" % (line, line + LINE_BYTES, limit))
        b.line("wait %d" % (400 if settle else 8))
    elif phase == "compute":
        low, high = pj.b_range()
        b.line("wait_beat %016x %016x 1 %d" % (low, high, limit))
        b.line("wait 16")
    elif phase == "merge":
        low, high = pj.c_range()
        b.line("wait_wr %016x %016x 1 %d" % (low, high, limit))
    elif phase == "last":
        low, high = pj.c_range()
        b.line("wait_wr %016x %016x %d %d" % (low, high, (pj.rows - 1) * pj.c_lines, limit))
    elif phase == "held":
        # A closed window waits in dsk_part's build engine while the lanes
        # refine the one before, seen at dsk_part's ports by the testbench
        b.line("wait_part_held %d" % limit)
    else:
        raise ValueError(phase)


def ring_range(b, ring="ring"):
    base = b.rings[ring]["base"]
    return base, base + 64 * jb.DESC_BYTES


def measure_stop(b):
    """Issue stop at the port and by LANE_BUSY, then quiet and nothing outstanding."""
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


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
STREAM_ERRORS = {
    "rd_coord": ("err_rd", jb.CAUSE_RDERR, 1, "coord_range"),
    "rd_row": ("err_rd", jb.CAUSE_RDERR, 2, "b_range"),
    "rd_merge": ("err_rd", jb.CAUSE_RDERR, 3, "c_range"),
    "wr_merge": ("err_wr", jb.CAUSE_WRERR, 4, "c_range"),
}


def phase_setup(b, windows=PHASE_WINDOWS):
    from .cases import plain_job, wait_init
    b.new_ring()
    pj = PhaseJob(b, windows=windows)
    b.add_job(pj.job)
    good = b.add_job(plain_job(b, "bf16", 20, 150))
    b.mem_cfg(*FULL_BACKPRESSURE)
    b.start_ring()
    wait_init(b)
    return pj, good


def case_phase_abort(phase, windows=PHASE_WINDOWS):
    def build(b):
        pj, good = phase_setup(b, windows)
        pj.job.fail(jb.CAUSE_ABORT, 0)
        b.line("arm abort %016x %016x" % ring_range(b))
        b.csr_wr(CSR_RING_HEAD, 2)
        phase_point(b, pj, phase, settle=True)
        b.line("abort")
        measure_stop(b)
        b.expect_error(jb.CAUSE_ABORT, 0, [pj.job], err_addr=0, tail=1)
        next_job(b, good)
    return build


def stream_slice(pj, stream, phase):
    """Lines of a stream whose reads belong to the phase, or None for the whole stream.

    Coordinate and row reads may be requested well before their data is
    used, so an error placed when the phase is reached could miss every
    later burst. Instead the error sits from the start on the lines that
    belong to the phase, and the script checks that it has not fired
    before the phase is reached.
    """
    if stream == "rd_coord":
        line = pj.index_line(0, index_position(pj, phase))
        return line, line + LINE_BYTES
    if stream == "rd_row":
        window = {"compute": 0, "merge": pj.windows - 1}[phase]
        keys = np.unique(pj.job.ckeys()[pj.starts[window]:])
        low = pj.job.b_addr(int(keys[0]))
        return low, low + LINE_BYTES
    return None


def case_phase_stream(stream, phase, resp):
    def build(b):
        pj, good = phase_setup(b, LONG_WINDOWS if stream == "rd_coord" else PHASE_WINDOWS)
        command, cause, detail, region = STREAM_ERRORS[stream]
        low, high = getattr(pj, region)()
        pj.job.fail(cause, detail)
        b.line("arm error %016x %016x" % ring_range(b))
        placed = stream_slice(pj, stream, phase)
        if placed:
            low, high = placed
            b.line("%s %016x %016x %d" % (command, low, high, resp))
        b.csr_wr(CSR_RING_HEAD, 2)
        # A coordinate line of window 0 arrives in fill, and the first row
        # reads of window 0 start its compute, so neither needs a wait
        first = phase == "fill" or (stream == "rd_row" and phase == "compute")
        if placed and not first:
            phase_point(b, pj, phase)
            b.line("expect_armed")
        elif not placed:
            phase_point(b, pj, phase)
            b.line("%s %016x %016x %d" % (command, low, high, resp))
        measure_stop(b)
        b.expect_error(cause, detail, [pj.job], resp=resp, tail=1,
                       addr_window=(low - 64 * LINE_BYTES, high))
        next_job(b, good)
    return build


def index_position(pj, phase):
    rows = pj.rows // pj.windows
    return {
        "fill": 40,
        # Ten lines past the line that closes window 0, so reordered reads
        # of the arrays still bring it after the close
        "partition": min(pj.starts[1] + 160, pj.starts[2] - 1),
        "compute": pj.starts[pj.windows - 4] + 40,
        "merge": pj.starts[pj.windows - 1] + rows,
    }[phase]


def case_phase_index(phase):
    def build(b):
        pj, good = phase_setup(b, LONG_WINDOWS)
        position = index_position(pj, phase)
        job = pj.job
        job.idx[position, 0] = job.extents[0]
        job.bad_nnz = position
        job.fail(jb.CAUSE_INDEX, 0)
        # The arrays were written before the index was spoiled
        job.write_arrays(b.mem)
        b.line("arm line %016x %016x %016x" % (ring_range(b) + (pj.index_line(0, position),)))
        b.csr_wr(CSR_RING_HEAD, 2)
        # The phase must be reached before the bad index arrives
        if phase != "fill":
            phase_point(b, pj, "partition" if phase == "partition" else
                        "compute" if phase == "compute" else "merge")
            b.line("expect_armed")
        measure_stop(b)
        b.expect_error(jb.CAUSE_INDEX, 0, [job], err_addr=0, err_nnz=position, tail=1)
        next_job(b, good)
    return build


def case_phase_desc(b):
    from .cases import corrupt, fill_operands, make_job, place, plain_job, wait_init
    b.new_ring()
    bad = make_job(b.rng, 3, 0b011, 32, "fp32", 60)
    fill_operands(bad, b.rng)
    place(bad, b.layout)
    corrupt(bad, "stride")
    bad.fail(jb.CAUSE_DESC, jb.FIELD_STRIDE, "untouched")
    b.add_job(bad)
    good = b.add_job(plain_job(b, "bf16", 20, 100))
    b.mem_cfg(*FULL_BACKPRESSURE)
    b.start_ring()
    wait_init(b)
    b.line("arm line %016x %016x %016x" % (ring_range(b) + (bad.desc_addr + LINE_BYTES,)))
    b.csr_wr(CSR_RING_HEAD, 2)
    measure_stop(b)
    b.expect_error(jb.CAUSE_DESC, jb.FIELD_STRIDE, [bad], err_addr=bad.desc_addr, tail=1)
    next_job(b, good)


def reset_point_partition(b, pj):
    """Script line that waits until window 0 is handed over and not yet issued.

    The value beat of the first nonzero of window 1 is read ahead and can
    arrive while window 0 still fills, so the reset waits instead for the
    read request of a value burst RESET_AHEAD_VALUES further on. The stream
    holds four bursts of 128 values, so that request needs the join past the
    first nonzero of window 1, which closes window 0 and hands it over. At
    k = 128 the partition of window 0 then takes far longer than the join
    needs to reach the request.
    """
    limit = max_cycles([pj.job], b.cfg)
    first = pj.value_line(pj.starts[1] + RESET_AHEAD_VALUES)
    b.line("wait_rd %016x %016x 1 %d" % (first, first + BURST_LINES * LINE_BYTES, limit))


def case_phase_reset(phase, windows=PHASE_WINDOWS):
    def build(b):
        from .cases import plain_job, wait_init
        b.new_ring()
        b.new_ring("second", high=True)
        pj = PhaseJob(b, windows=windows)
        busy = pj.job
        busy.c_check = "loose"
        busy.status_values = [busy.status_init, jb.status_done()]
        b.add_job(busy)
        good = b.add_job(plain_job(b, "fp16", 33, 150), ring="second")
        b.mem_cfg(*FULL_BACKPRESSURE)
        b.start_ring()
        wait_init(b)
        b.csr_wr(CSR_RING_HEAD, 1)
        if phase == "partition":
            reset_point_partition(b, pj)
        else:
            phase_point(b, pj, phase)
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
    return build


def case_error_sequence(b):
    """Four failing jobs in a row, then a good one: the error registers follow each."""
    from .cases import corrupt, fill_operands, make_job, place, plain_job
    b.new_ring()
    index_job = make_job(b.rng, 3, 0b010, 16, "fp32", 120)
    fill_operands(index_job, b.rng)
    place(index_job, b.layout)
    index_job.idx[57, 2] = index_job.extents[2]
    index_job.bad_nnz = 57
    index_job.fail(jb.CAUSE_INDEX, 2)
    b.add_job(index_job)

    row_job = plain_job(b, "fp32", 32, 150)
    row_key = row_job.ckeys()[0]
    row_job.fail(jb.CAUSE_RDERR, 2)
    b.add_job(row_job)

    desc_job = make_job(b.rng, 3, 0b011, 16, "fp32", 40)
    fill_operands(desc_job, b.rng)
    place(desc_job, b.layout)
    corrupt(desc_job, "format")
    desc_job.fail(jb.CAUSE_DESC, jb.FIELD_FORMAT, "untouched")
    b.add_job(desc_job)

    abort_job = plain_job(b, "fp32", 128, 1500)
    abort_job.fail(jb.CAUSE_ABORT, 0)
    b.add_job(abort_job)

    good = b.add_job(plain_job(b, "int8", 17, 120))
    b.random_mem_cfg()
    b.start_ring()
    b.csr_wr(CSR_RING_HEAD, 5)

    b.expect_error(jb.CAUSE_INDEX, 2, [index_job], err_addr=0, err_nnz=57, tail=1)
    low = row_job.b_addr(row_key)
    b.line("err_rd %016x %016x 2" % (low, low + LINE_BYTES))
    b.resume()
    b.expect_error(jb.CAUSE_RDERR, 2, [row_job], resp=2, tail=2,
                   addr_window=(low - 64 * LINE_BYTES, low + LINE_BYTES))
    b.line("err_clear")
    b.resume()
    b.expect_error(jb.CAUSE_DESC, jb.FIELD_FORMAT, [desc_job], err_addr=desc_job.desc_addr,
                   tail=3)
    b.resume()
    b.line("wait_rd %016x %016x 1 %d" % (abort_job.b_base, abort_job.b_end(),
                                         max_cycles([abort_job], b.cfg)))
    b.line("abort")
    b.expect_error(jb.CAUSE_ABORT, 0, [abort_job], err_addr=0, tail=4)
    b.resume()
    b.line("wait_done %d" % max_cycles([good], b.cfg))
    # The good job cleared the error registers at its descriptor fetch, and
    # STATUS keeps the cause of the last failed job
    b.csr_rd(CSR_STATUS, STATUS_INIT | (jb.CAUSE_ABORT << 4), 0xF7)
    for ofs in (CSR_ERR_CAUSE, CSR_ERR_ADDR_LO, CSR_ERR_ADDR_HI, CSR_ERR_NNZ):
        b.csr_rd(ofs, 0)
    b.read_counters(good)
    b.finish()


def case_abort_status_write(failing):
    """ABORT while the status write waits for its response.

    The response of the status write is held back 300 cycles, so the abort
    acts after AWVALID and before the RING_TAIL advance. The word goes out
    as issued, the ring halts, and ERR_CAUSE reads ABORT only for a job that
    had no cause of its own.
    """
    def build(b):
        from .cases import plain_job
        b.new_ring()
        job = plain_job(b, "fp32", 20, 200)
        if failing:
            low = job.b_addr(job.ckeys()[job.nnz // 2])
            job.fail(jb.CAUSE_RDERR, 2)
        b.add_job(job)
        good = b.add_job(plain_job(b, "bf16", 16, 120))
        b.random_mem_cfg()
        status_line = line_of(job.desc_addr + 0x0C)
        b.line("wr_delay %016x %016x 300" % (status_line, status_line + LINE_BYTES))
        if failing:
            b.line("err_rd %016x %016x 2" % (low, low + LINE_BYTES))
        b.start_ring()
        b.csr_wr(CSR_RING_HEAD, 2)
        b.line("wait_wr %016x %016x 1 %d" % (status_line, status_line + LINE_BYTES,
                                             max_cycles([job], b.cfg)))
        b.line("abort")
        b.line("wait_irq %d" % max_cycles([job], b.cfg))
        cause = jb.CAUSE_RDERR if failing else jb.CAUSE_ABORT
        detail = 2 if failing else 0
        b.csr_rd(CSR_STATUS, STATUS_HALTED | (cause << 4), 0xF3)
        b.csr_rd(CSR_ERR_CAUSE, cause | (detail << 8), 0xFF0F)
        b.csr_rd(CSR_RING_TAIL, 1, 0x3F)
        b.csr_rd(CSR_IRQ_STATUS, 0x2 if failing else 0x3, 0x3)
        b.csr_wr(CSR_IRQ_STATUS, 0x3)
        b.line("err_clear")
        b.resume()
        b.line("wait_done %d" % max_cycles([good], b.cfg))
        b.csr_rd(CSR_STATUS, STATUS_INIT, 0x7)
        b.read_counters(good)
        b.finish()
    return build


# -----------------------------------------------------------------------------
# Registry entries
# -----------------------------------------------------------------------------
PHASE_CI = {
    "abort_phase_merge",
    "slverr_wr_merge_phase_last",
    "index_err_phase_compute",
    "reset_phase_compute",
    "err_regs_sequence",
    "abort_status_write_done",
}


def phase_cases():
    """(name, build, group, note) of every phase case."""
    entries = []
    for phase in PHASES:
        entries.append(("abort_phase_%s" % phase, case_phase_abort(phase), "error",
                        "abort at the %s phase, full backpressure" % phase))
    for stream, phases in (("rd_coord", ["fill", "partition", "compute"]),
                           ("rd_row", ["compute", "merge"]),
                           ("rd_merge", ["merge"]),
                           ("wr_merge", ["merge", "last"])):
        for phase in phases:
            entries.append(("slverr_%s_phase_%s" % (stream, phase),
                            case_phase_stream(stream, phase, 2), "error",
                            "SLVERR on the %s stream at the %s phase" % (stream, phase)))
    entries.append(("decerr_rd_row_phase_compute", case_phase_stream("rd_row", "compute", 3),
                    "error", "DECERR on the row stream at the compute phase"))
    entries.append(("decerr_wr_merge_phase_last", case_phase_stream("wr_merge", "last", 3),
                    "error", "DECERR on the merge write at the last merge"))
    for phase in ("fill", "partition", "compute", "merge"):
        entries.append(("index_err_phase_%s" % phase, case_phase_index(phase), "error",
                        "out-of-range index arriving at the %s phase" % phase))
    entries.append(("desc_err_phase_fetch", case_phase_desc, "error",
                    "malformed descriptor under full backpressure, issue stop measured"))
    for phase in PHASES:
        entries.append(("reset_phase_%s" % phase, case_phase_reset(phase), "reset",
                        "reset at the %s phase, first-cycle access, then a good job" % phase))
    entries.append(("abort_phase_held", case_phase_abort("held", LONG_WINDOWS), "error",
                    "abort while a window waits behind the refining lanes of dsk_part"))
    entries.append(("reset_phase_held", case_phase_reset("held", LONG_WINDOWS), "reset",
                    "reset while a window waits behind the refining lanes of dsk_part"))
    entries.append(("err_regs_sequence", case_error_sequence, "error",
                    "index, read, descriptor and abort errors in a row"))
    entries.append(("abort_status_write_done", case_abort_status_write(False), "error",
                    "abort during the status write of a job that completes"))
    entries.append(("abort_status_write_failed", case_abort_status_write(True), "error",
                    "abort during the status write of a job with a read error"))
    return entries
