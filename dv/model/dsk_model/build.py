# =============================================================================
# build.py : case folder builder, placement and script writer
# =============================================================================

import json
import os

import numpy as np

from . import formats as fm
from . import job as jb
from . import traffic as tm
from . import window as wm
from .memory import LINE_BYTES, Memory, line_range, merge_ranges

# CSR offsets
CSR_ID = 0x000
CSR_VERSION = 0x004
CSR_CTRL = 0x008
CSR_STATUS = 0x00C
CSR_RING_LO = 0x010
CSR_RING_HI = 0x014
CSR_RING_HEAD = 0x018
CSR_RING_TAIL = 0x01C
CSR_IRQ_STATUS = 0x020
CSR_IRQ_ENABLE = 0x024
CSR_ERR_CAUSE = 0x030
CSR_ERR_ADDR_LO = 0x034
CSR_ERR_ADDR_HI = 0x038
CSR_ERR_NNZ = 0x03C
CSR_PART_ALPHA = 0x040
CSR_PART_LCUT = 0x044
CSR_PART_LBAL = 0x048
CSR_PART_BUDGET = 0x04C
CSR_PART_CAP = 0x050
CSR_PART_CTRL = 0x054
CSR_PART_MOVE_COST = 0x058
CSR_WIN_CTRL = 0x05C
CSR_CNT_BASE = 0x100

CTRL_ENABLE = 0x1
CTRL_ABORT = 0x2
CTRL_RESUME = 0x4

STATUS_BUSY = 0x1
STATUS_HALTED = 0x2
STATUS_INIT = 0x4

COUNTERS = [
    "CYCLES", "ACTIVE", "LANE_BUSY", "B_ROWS", "B_LINES", "WIN_KEYS",
    "WINDOWS", "CLOSE_NNZ", "CLOSE_BCAP", "CLOSE_CCAP", "CLOSE_HASH",
    "STALL_COORD", "STALL_QUEUE", "STALL_SLOT", "STALL_ROW", "STALL_DRAIN",
    "MERGES", "RD_BEATS", "IDLE_WINDOW", "IDLE_TAIL", "IDLE_BLINE", "IDLE_HOLD",
    "IDLE_DRAIN", "C_EVICT", "C_MOVE", "IDLE_SLOT",
]

IDLE_COUNTERS = ["IDLE_WINDOW", "IDLE_TAIL", "IDLE_BLINE", "IDLE_HOLD", "IDLE_DRAIN",
                 "IDLE_SLOT"]

INIT_CYCLES = 4200

# Regions dumped whole only below these sizes
C_DUMP_WHOLE = 1 << 20
B_DUMP_WHOLE = 1 << 18
B_DUMP_ROWS = 16384
ARRAY_DUMP = 1 << 18


class Layout:
    """Address allocator: near region for small things, far region for spans."""

    def __init__(self, rng, near=0x0010_0000, far=1 << 36):
        self.rng = rng
        self.near = near
        self.far = far

    def alloc(self, nbytes, align=LINE_BYTES):
        base = jb.round_up(self.near, align)
        base += LINE_BYTES * int(self.rng.integers(0, 3))
        self.near = base + jb.round_up(max(nbytes, 1), LINE_BYTES)
        return base

    def alloc_far(self, nbytes):
        base = jb.round_up(self.far, 1 << 20)
        self.far = base + jb.round_up(max(nbytes, 1), LINE_BYTES) + (1 << 20)
        return base

    def span(self, nbytes):
        if nbytes > (64 << 20):
            return self.alloc_far(nbytes)
        return self.alloc(nbytes)


def place(job, layout, b_pad_lines=0, c_pad_lines=0):
    """Place arrays, B and C; strides cover a row plus optional padding."""
    for m in range(job.order):
        job.idx_base[m] = layout.alloc(4 * job.nnz)
    job.val_base = layout.alloc(job.nnz * job.fmt.nbytes)
    job.b_stride = jb.round_up(job.b_row_bytes, LINE_BYTES) + LINE_BYTES * b_pad_lines
    job.c_stride = jb.round_up(job.c_row_bytes, LINE_BYTES) + LINE_BYTES * c_pad_lines
    job.b_base = layout.span(job.p_c * job.b_stride)
    job.c_base = layout.span(job.p_f * job.c_stride)


class CaseBuild:
    """Everything written into one case folder."""

    def __init__(self, name, seed, cfg=wm.PRODUCT):
        self.name = name
        self.seed = seed
        self.cfg = cfg
        self.rng = np.random.default_rng(seed)
        self.mem = Memory()
        self.extra_mem = {}
        self.layout = Layout(self.rng)
        self.jobs = []
        self.rings = {}
        self.script = ["# case %s" % name, "mem mem.hex"]
        self.dumps = []
        self.counter_job = None
        self.measure = None
        self.csr_checks = []
        self.notes = []
        self.order_rows = []
        self.move_check = None

    # -------------------------------------------------------------------------
    # Rings and jobs
    # -------------------------------------------------------------------------
    def new_ring(self, name="ring", high=False):
        if high:
            base = (1 << 32) + 0x0123_0000
        else:
            base = 0x0001_0000 + 0x2000 * len(self.rings)
        self.rings[name] = {"base": base, "jobs": []}
        return base

    def add_job(self, job, ring="ring", slot=None, mem=None):
        ring_info = self.rings[ring]
        if slot is None:
            slot = len(ring_info["jobs"])
        job.desc_addr = ring_info["base"] + jb.DESC_BYTES * slot
        ring_info["jobs"].append(job)
        target = self.mem if mem is None else self.extra_mem[mem]
        target.write(job.desc_addr, job.descriptor(self.rng))
        job.write_arrays(target)
        job.write_operands(target, self.rng)
        self.jobs.append(job)
        return job

    # -------------------------------------------------------------------------
    # Script
    # -------------------------------------------------------------------------
    def line(self, text):
        self.script.append(text)

    def csr_wr(self, ofs, data):
        self.line("csr_wr %03x %08x" % (ofs, data & 0xFFFFFFFF))

    def csr_rd(self, ofs, expect, mask=0xFFFFFFFF):
        self.line("csr_rd %03x %08x %08x" % (ofs, expect & 0xFFFFFFFF, mask))

    def csr_capture(self, ofs):
        self.line("csr_rd %03x 00000000 00000000" % ofs)

    def mem_cfg(self, lat_min, lat_max, beats, backpressure, reorder):
        self.line("mem_cfg %d %d %d %d %d" % (lat_min, lat_max, beats, backpressure, reorder))

    def random_mem_cfg(self):
        lat_min = int(self.rng.integers(1, 40))
        lat_max = lat_min + int(self.rng.integers(0, 120))
        backpressure = int(self.rng.choice([0, 5, 10, 25]))
        reorder = int(self.rng.integers(0, 2))
        self.mem_cfg(lat_min, lat_max, 1, backpressure, reorder)

    def start_ring(self, ring="ring", irq=True):
        base = self.rings[ring]["base"]
        self.csr_wr(CSR_RING_LO, base & 0xFFFFFFFF)
        self.csr_wr(CSR_RING_HI, base >> 32)
        if irq:
            self.csr_wr(CSR_IRQ_ENABLE, 0x3)
        self.csr_wr(CSR_CTRL, CTRL_ENABLE)

    def run_jobs(self, head, jobs, status_mask=0xF7):
        self.csr_wr(CSR_RING_HEAD, head % 64)
        self.line("wait_done %d" % max_cycles(jobs, self.cfg))
        self.csr_rd(CSR_STATUS, STATUS_INIT, status_mask)
        self.csr_rd(CSR_RING_TAIL, head % 64, 0x3F)
        self.csr_rd(CSR_IRQ_STATUS, 0x1, 0x1)
        self.csr_wr(CSR_IRQ_STATUS, 0x3)

    def read_counters(self, job):
        self.counter_job = job
        for index in range(len(COUNTERS)):
            self.csr_capture(CSR_CNT_BASE + 8 * index)
            self.csr_capture(CSR_CNT_BASE + 8 * index + 4)

    def expect_error(self, cause, detail, jobs, err_addr=None, err_nnz=0, resp=0,
                     addr_window=None, tail=None):
        """Wait for the error interrupt and check the error registers."""
        self.line("wait_irq %d" % max_cycles(jobs, self.cfg))
        self.csr_rd(CSR_STATUS, STATUS_HALTED | (cause << 4), 0xF3)
        # The AXI response field is only defined for read and write errors
        cause_mask = 0x3FF0F if resp else 0xFF0F
        self.csr_rd(CSR_ERR_CAUSE, cause | (detail << 8) | (resp << 16), cause_mask)
        if err_addr is not None:
            self.csr_rd(CSR_ERR_ADDR_LO, err_addr & 0xFFFFFFFF)
            self.csr_rd(CSR_ERR_ADDR_HI, err_addr >> 32)
        else:
            self.csr_capture(CSR_ERR_ADDR_LO)
            self.csr_capture(CSR_ERR_ADDR_HI)
            low, high = addr_window
            self.csr_checks.append({"check": "err_addr", "low": low, "high": high})
        self.csr_rd(CSR_ERR_NNZ, err_nnz)
        if tail is not None:
            self.csr_rd(CSR_RING_TAIL, tail, 0x3F)
        self.csr_rd(CSR_IRQ_STATUS, 0x2, 0x2)
        self.csr_wr(CSR_IRQ_STATUS, 0x3)

    def resume(self):
        self.csr_wr(CSR_CTRL, CTRL_ENABLE | CTRL_RESUME)

    def trace_order(self, job, rows):
        """Print the job's C writes, and expect each traced row's merges in window order.

        Memory after each merge of a row holds C_in plus the row's products of
        every window up to some window, and that window grows from merge to
        merge. The first line of the row is compared.
        """
        self.line("trace_wr %016x %016x" % (job.c_base, job.c_end()))
        windows = job_windows(job, self.cfg)
        window_of = np.zeros(job.nnz, dtype=np.int64)
        for window in windows:
            window_of[window.start:window.start + window.nnz] = window.number
        width = min(job.k, 16)
        okeys = job.okeys()
        ckeys = job.ckeys()
        values = fm.decode(job.val_bits, job.fmt).astype(np.float64)
        bvals = fm.decode(job.b_bits, job.fmt).astype(np.float64)
        for row in rows:
            cpos = int(np.searchsorted(job.c_rows, row))
            total = job.c_values[cpos, :width].astype(np.float64).copy()
            magnitude = np.abs(total)
            count = 0
            prefixes = []
            members = np.flatnonzero(okeys == row)
            for number in sorted(set(window_of[members].tolist())):
                for n in members[window_of[members] == number]:
                    bpos = int(np.searchsorted(job.b_keys, ckeys[n]))
                    product = values[n] * bvals[bpos, :width].astype(np.float64)
                    total = total + product
                    magnitude = magnitude + np.abs(product)
                    count += 1
                if job.fmt.is_int:
                    bound = np.zeros(width)
                    value = fm.wrap_int32(total.astype(np.int64)).astype(np.float64)
                else:
                    bound = jb.error_bound(total, magnitude, count + 2)
                    value = total
                prefixes.append({"window": int(number), "value": value.tolist(),
                                 "bound": np.asarray(bound).tolist()})
            self.order_rows.append({"job": self.jobs.index(job), "row": int(row),
                                    "addr": job.c_addr(row), "width": width,
                                    "format": job.fmt.name, "prefixes": prefixes})

    # -------------------------------------------------------------------------
    # Dumps
    # -------------------------------------------------------------------------
    def dump_lines(self, lines, gap_lines=8):
        for start, size in merge_ranges(lines, gap_lines):
            name = "dump_%03d.hex" % len(self.dumps)
            self.dumps.append({"addr": start, "bytes": size, "file": name})
            self.line("dump %016x %x %s" % (start, size, name))

    def dump_job(self, job):
        lines = line_range(job.desc_addr, jb.DESC_BYTES)
        if job.p_f * job.c_stride <= C_DUMP_WHOLE:
            lines += line_range(job.c_base, job.p_f * job.c_stride)
        else:
            for row in job.c_rows:
                lines += line_range(job.c_addr(row), job.c_stride)
        if job.p_c * job.b_stride <= B_DUMP_WHOLE:
            lines += line_range(job.b_base, job.p_c * job.b_stride)
        elif len(job.b_keys) * job.b_stride // LINE_BYTES <= B_DUMP_ROWS:
            for key in job.b_keys:
                lines += line_range(job.b_addr(key), job.b_stride)
        else:
            self.notes.append("job at %x: B not dumped (%d rows)" % (job.desc_addr, len(job.b_keys)))
        spans = job.array_spans()
        if sum(size for _, size in spans) <= ARRAY_DUMP:
            for addr, size in spans:
                lines += line_range(addr, size)
        self.dump_lines(lines)

    def finish(self):
        for job in self.jobs:
            self.dump_job(job)
        self.line("end")

    # -------------------------------------------------------------------------
    # Files
    # -------------------------------------------------------------------------
    def write(self, out_dir):
        folder = os.path.join(out_dir, self.name)
        os.makedirs(folder, exist_ok=True)
        for entry in os.listdir(folder):
            if entry.startswith("dump_") or entry.startswith("expect_"):
                os.remove(os.path.join(folder, entry))
        self.mem.save_hex(os.path.join(folder, "mem.hex"))
        for name, mem in self.extra_mem.items():
            mem.save_hex(os.path.join(folder, name))
        with open(os.path.join(folder, "script.txt"), "w") as out:
            out.write("\n".join(self.script) + "\n")
        jobs = []
        for number, job in enumerate(self.jobs):
            jobs.append(self.job_record(folder, number, job))
        record = {
            "case": self.name,
            "seed": self.seed,
            "config": {
                "n_clusters": self.cfg.n_clusters,
                "window_nnz": self.cfg.window_nnz,
                "rc_lines": self.cfg.rc_lines,
                "acc_lines": self.cfg.acc_lines,
                "lanes": self.cfg.lanes,
            },
            "dumps": self.dumps,
            "jobs": jobs,
            "counters": self.counter_record(),
            "measure": self.measure,
            "csr_checks": self.csr_checks,
            "notes": self.notes,
            "order_rows": self.order_rows,
        }
        with open(os.path.join(folder, "expect.json"), "w") as out:
            json.dump(record, out, indent=1)
        return folder

    def job_record(self, folder, number, job):
        record = {
            "job": number,
            "desc_addr": job.desc_addr,
            "format": job.fmt.name,
            "k": job.k,
            "nnz": job.nnz,
            "c_base": job.c_base,
            "c_stride": job.c_stride,
            "c_end": job.c_base + job.p_f * job.c_stride,
            "b_base": job.b_base,
            "b_end": job.b_base + job.p_c * job.b_stride,
            "arrays": [list(span) for span in job.array_spans()],
            "c_check": job.c_check,
            "status": job_status_record(job),
        }
        if job.c_check == "untouched":
            return record
        if job.c_check == "loose":
            rows = np.unique(job.loose_okeys()) if job.nnz else np.zeros(0, np.uint64)
            np.savez_compressed(os.path.join(folder, "expect_j%d.npz" % number), rows=rows)
        else:
            expect = job.expected()
            arrays = {"rows": expect["rows"], "value": expect["value"], "count": expect["count"]}
            if "bound" in expect:
                arrays["bound"] = expect["bound"]
                arrays["magnitude"] = expect["magnitude"]
            np.savez_compressed(os.path.join(folder, "expect_j%d.npz" % number), **arrays)
        record["expect_file"] = "expect_j%d.npz" % number
        return record

    def counter_record(self):
        job = self.counter_job
        if job is None:
            return None
        windows = job_windows(job, self.cfg)
        limits = wm.counter_limits(windows)
        distinct = len(np.unique(job.ckeys())) if job.nnz else 0
        rows = len(np.unique(job.okeys())) if job.nnz else 0
        # A row merges once per partial: at least once, at most once per
        # window that holds it. Which rows stay resident is the scheduler's
        # choice, so only the range is checked.
        limits["MERGES"] = (rows, sum(w.rows for w in windows))
        b_lines = self.cfg.b_lines(job.k, job.fmt.nbytes)
        if job.fmt.prod_log2 == 0:
            lane_busy = (job.nnz * job.k, job.nnz * job.k)
        else:
            group = 1 << job.fmt.prod_log2
            ops = sum(int(np.sum(-(-w.row_degrees() // group))) for w in windows)
            lane_busy = (ops * job.k, job.nnz * job.k)
        coord_lines = sum(len(line_range(addr, size)) for addr, size in job.array_spans())
        record = {
            "limits": {name: list(value) for name, value in limits.items()},
            "lane_busy": list(lane_busy),
            "b_rows_min": distinct,
            "b_lines_per_row": b_lines,
            "c_lines_per_row": self.cfg.c_lines(job.k),
            "window_key_sum": limits["WIN_KEYS"][0],
            "nnz": job.nnz,
            "distinct_rows": rows,
            "c_rows_total": self.cfg.n_clusters * self.cfg.c_rows_cap(job.k),
            # Descriptor (two lines) and every line of the index and value arrays
            "rd_beats_fixed": (2 + coord_lines) if job.nnz else 0,
        }
        if self.move_check is not None:
            record["c_move"] = self.move_check
        if self.measure is not None and job.nnz:
            estimate = tm.read_beats(job, self.cfg, windows=windows)
            record["model_traffic"] = {name: estimate[name] for name in (
                "read_beats", "compute_cycles", "ceiling", "merges", "moves", "evictions",
                "b_fetches", "c_policy", "b_policy", "c_level")}
        return record


def effective_level(c_level):
    """C_LEVEL as the block uses it: 0 and values above 8 act as 8."""
    return 8 if c_level == 0 or c_level > 8 else c_level


def job_windows(job, cfg):
    """Windows of a job at the C-row level it starts with."""
    return tm.level_windows(job, cfg, effective_level(job.c_level))


def job_status_record(job):
    return {"values": [int(value) for value in job.status_values],
            "initial": job.status_init}


def max_cycles(jobs, cfg):
    """Generous completion limit for a wait command."""
    total = INIT_CYCLES + 20000
    for job in jobs:
        c_lines = cfg.c_lines(job.k)
        b_lines = cfg.b_lines(job.k, job.fmt.nbytes)
        total += 10000 + job.nnz * (2 * (b_lines + c_lines) + 8)
    return total
