# =============================================================================
# cases_random.py : random jobs drawn over the whole job space
# =============================================================================

import zlib

import numpy as np

from . import formats as fm
from . import job as jb
from .build import (CSR_ERR_ADDR_HI, CSR_ERR_ADDR_LO, CSR_ERR_CAUSE, CSR_ERR_NNZ,
                    CSR_ID, CSR_CTRL, CSR_IRQ_STATUS, CSR_PART_ALPHA, CSR_PART_BUDGET,
                    CSR_PART_CAP, CSR_PART_CTRL, CSR_PART_LBAL, CSR_PART_LCUT,
                    CSR_PART_MOVE_COST, CSR_RING_HEAD, CSR_RING_TAIL, CSR_STATUS,
                    CSR_WIN_CTRL, STATUS_INIT, Layout, max_cycles, place)
from .memory import LINE_BYTES

# Seed names: one adjective and one noun
SEED_FIRST = [
    "amber", "brisk", "calm", "dusty", "eager", "faint", "gentle", "hollow",
    "icy", "jolly", "keen", "lofty", "mellow", "nimble", "olive", "pale",
    "quiet", "rapid", "silver", "tawny", "umber", "vivid", "wary", "young",
    "zesty", "bold", "crisp", "dapper", "early", "fluent", "grassy", "hardy",
    "ivory", "jade", "knotty", "lucid", "misty", "noble", "ochre", "plain",
]
SEED_SECOND = [
    "falcon", "badger", "cedar", "delta", "ember", "fjord", "grove", "heron",
    "inlet", "juniper", "kestrel", "lantern", "meadow", "nettle", "orchid",
    "pebble", "quarry", "raven", "spruce", "thistle", "upland", "valley",
    "willow", "yarrow", "zephyr", "anchor", "bramble", "canyon", "dune",
    "estuary", "fern", "glacier", "harbor", "island", "jetty", "kelp",
    "lagoon", "marsh", "nutmeg", "otter",
]

FORMATS = ["fp32", "bf16", "fp16", "e4m3", "e5m2", "int8"]
K_EDGES = [1, 2, 3, 7, 15, 16, 17, 31, 32, 33, 48, 63, 64, 65, 127, 128, 129,
           255, 256, 257, 383, 496, 511, 512]
EXTENT_HIGH = {2: 300, 3: 64, 4: 24, 5: 14, 6: 10}

# Nonzeros per job in windows, times C lines per row, at most this much, so
# a job computes for about 20,000 cycles per cluster at most in either build
WORK_LIMIT = 72.0
CASE_WORK_LIMIT = 110.0

EVENTS = ["index", "axi", "desc", "abort", "reset"]
AXI_STREAMS = {
    "rd_desc": (jb.CAUSE_RDERR, 0),
    "rd_coord": (jb.CAUSE_RDERR, 1),
    "rd_row": (jb.CAUSE_RDERR, 2),
    "rd_merge": (jb.CAUSE_RDERR, 3),
    "wr_merge": (jb.CAUSE_WRERR, 4),
    "wr_status": (jb.CAUSE_WRERR, 5),
}
DESC_FIELDS = ["order", "cmask", "extent", "keywidth", "k", "format", "align", "stride",
               "addr", "overlap"]

PART_REGISTERS = {
    "alpha": (CSR_PART_ALPHA, 0x0100),
    "lcut": (CSR_PART_LCUT, 0x0100),
    "lbal": (CSR_PART_LBAL, 0x0004),
    "budget": (CSR_PART_BUDGET, 0x2000),
    "cap": (CSR_PART_CAP, 0x0126),
    "move_cost": (CSR_PART_MOVE_COST, 0x0400),
}

SLOW_MEMORY = (200, 400, 1, 50, 1)
FAST_MEMORY = (1, 4, 1, 0, 0)


def spec_seed(seed_name):
    return zlib.crc32(("random " + seed_name).encode())


DRAWS = len(SEED_FIRST) * len(SEED_SECOND)


def seed_names(count, start=0):
    """Seed names in a fixed order, both words changing from one to the next."""
    if start < 0 or count < 0 or start + count > DRAWS:
        raise ValueError("draws %d to %d lie outside 0 to %d" % (start, start + count - 1,
                                                                  DRAWS - 1))
    names = []
    for index in range(start, start + count):
        first = index % len(SEED_FIRST)
        second = (index // len(SEED_FIRST) + index) % len(SEED_SECOND)
        names.append("%s_%s" % (SEED_FIRST[first], SEED_SECOND[second]))
    return names


# -----------------------------------------------------------------------------
# Drawing a case
# -----------------------------------------------------------------------------
def log_uniform(rng, low, high):
    return float(np.exp(rng.uniform(np.log(low), np.log(high))))


def draw_k(rng):
    if rng.random() < 0.4:
        return int(rng.choice(K_EDGES))
    return int(rng.integers(1, 513))


def draw_extents(rng, order, cmask, wide):
    if wide:
        extents = [int(2 ** rng.uniform(1, 32)) for _ in range(order)]
        extents = [min(max(e, 1), (1 << 32) - 1) for e in extents]
        cmodes, fmodes = jb.mode_sets(order, cmask)
        # Keep both key spaces below 2^47 so the operands fit the address space
        for modes in (cmodes, fmodes):
            while jb.extent_product(extents, modes) >= 1 << 47:
                top = max(modes, key=lambda m: extents[m])
                extents[top] = max(1, extents[top] // 2)
        return extents
    extents = []
    for _ in range(order):
        if rng.random() < 0.1:
            extents.append(1)
        else:
            extents.append(int(log_uniform(rng, 2, EXTENT_HIGH[order] + 1)))
    return extents


def draw_cmask(rng, order):
    size = int(rng.integers(1, min(3, order) + 1))
    modes = rng.choice(order, size, replace=False)
    return int(sum(1 << int(m) for m in modes))


def draw_distribution(rng):
    roll = rng.random()
    if roll < 0.5:
        return ["uniform", 0.0]
    if roll < 0.9:
        return ["zipf", round(float(rng.uniform(0.6, 2.2)), 3)]
    return ["one", 0.0]


def draw_size(rng, k, event):
    """Nonzeros as a count or as a multiple of the window."""
    c_lines = -(-k // 16)
    limit = min(4.0, WORK_LIMIT / c_lines)
    roll = rng.random()
    if event in ("abort", "reset"):
        return ["windows", round(log_uniform(rng, 0.4, max(limit, 0.5)), 4)]
    if roll < 0.12:
        return ["count", int(rng.choice([1, 1, 2, 3, 5, 8, 13]))]
    if roll < 0.22:
        return ["windows", float(min(int(rng.integers(1, 4)), max(1, int(limit))))]
    return ["windows", round(log_uniform(rng, 0.02, limit), 4)]


def draw_job(rng, previous, event):
    share = previous is not None and previous["size"] != ["count", 0] and rng.random() < 0.2 \
        and event not in ("abort", "reset")
    if share:
        job = dict(previous)
        job["share_prev"] = True
    else:
        order = int(rng.integers(2, 7))
        cmask = draw_cmask(rng, order)
        job = {
            "order": order,
            "cmask": cmask,
            "extents": draw_extents(rng, order, cmask, rng.random() < 0.12),
            "share_prev": False,
            "rows": round(log_uniform(rng, 0.002, 1.5), 4),
            "keys": round(log_uniform(rng, 0.002, 1.5), 4),
            "trigger": str(rng.choice(["b", "b", "coord"])),
            "row_dist": draw_distribution(rng),
            "key_dist": draw_distribution(rng),
            "dup": round(float(rng.choice([0.0, 0.0, 0.0, rng.uniform(0.1, 0.9)])), 3),
            "sort": str(rng.choice(["none", "none", "none", "row", "key"])),
        }
    job["k"] = draw_k(rng)
    job["fmt"] = str(rng.choice(FORMATS))
    if not share and rng.random() < 0.15:
        # Many keys on few rows at a wide B row, so windows can close on B rows
        job["keys"] = round(float(rng.uniform(0.5, 1.5)), 4)
        job["rows"] = round(log_uniform(rng, 0.001, 0.02), 4)
        job["key_dist"] = ["uniform", 0.0]
        job["k"] = int(rng.integers(129, 513))
        job["fmt"] = str(rng.choice(["fp32", "fp32", "bf16", "fp16"]))
    job["cin"] = bool(rng.random() < 0.6)
    if not share:
        job["size"] = draw_size(rng, job["k"], event)
    job["special"] = bool(job["fmt"] != "int8" and rng.random() < 0.1)
    job["b_pad"] = int(rng.integers(0, 3))
    job["c_pad"] = int(rng.integers(0, 3))
    job["limit"] = None
    return job


def draw_registers(rng):
    values = {}
    for name, (_, reset) in PART_REGISTERS.items():
        values[name] = int(rng.choice([reset, reset, 0, 1, 0xFFFF, int(rng.integers(0, 0x10000)),
                                       int(rng.integers(0, 0x400))]))
    values["yield"] = int(rng.random() < 0.3)
    values["c_level"] = int(rng.choice([int(rng.integers(0, 16)), 4, 8, 1]))
    return values


def job_work(job):
    size = job["size"]
    windows = size[1] if size[0] == "windows" else 0.0
    return windows * -(-job["k"] // 16)


def draw(seed_name):
    rng = np.random.default_rng(spec_seed(seed_name))
    count = int(rng.choice([1, 1, 1, 1, 2, 2, 3, 4]))
    event = None
    if rng.random() < 0.3:
        kind = str(rng.choice(EVENTS, p=[0.2, 0.3, 0.15, 0.2, 0.15]))
        event = {"kind": kind, "job": int(rng.integers(0, count))}
        if kind == "axi":
            event["stream"] = str(rng.choice(list(AXI_STREAMS)))
            event["resp"] = int(rng.choice([2, 2, 3]))
        elif kind == "desc":
            event["field"] = str(rng.choice(DESC_FIELDS))
    jobs = []
    previous = None
    for number in range(count):
        job_event = event["kind"] if event and event["job"] == number else None
        job = draw_job(rng, previous, job_event)
        # A zero-nonzero job sits between others, never where an event needs traffic
        if number + 1 < count and job_event is None and not job["share_prev"] \
                and rng.random() < 0.08:
            job["size"] = ["count", 0]
        jobs.append(job)
        previous = job
    # Keep the whole case within the simulation budget
    total = sum(job_work(job) for job in jobs)
    if total > CASE_WORK_LIMIT:
        scale = CASE_WORK_LIMIT / total
        for job in jobs:
            if job["size"][0] == "windows":
                job["size"] = ["windows", round(max(job["size"][1] * scale, 0.02), 4)]
    spec = {
        "seed": int(rng.integers(0, 1 << 31)),
        "jobs": jobs,
        "registers": draw_registers(rng) if rng.random() < 0.5 else None,
        "mid_registers": None,
        "memory": str(rng.choice(["random"] * 17 + ["slow", "slow", "fast"])),
        "event": event,
        "garbage": bool(rng.random() < 0.5),
    }
    if event is None and rng.random() < 0.3:
        spec["mid_registers"] = draw_registers(rng)
    return spec


def spec_tag(spec):
    first = spec["jobs"][0]
    parts = ["rand", first["fmt"], "o%d" % first["order"], "k%d" % first["k"]]
    if len(spec["jobs"]) > 1:
        parts.append("%djobs" % len(spec["jobs"]))
    if spec["registers"] or spec["mid_registers"]:
        parts.append("regs")
    event = spec["event"]
    if event:
        if event["kind"] == "axi":
            parts.append(("slverr_" if event["resp"] == 2 else "decerr_") + event["stream"])
        elif event["kind"] in ("index", "desc"):
            parts.append(event["kind"] + "_err")
        else:
            parts.append(event["kind"])
    return "_".join(parts)


def random_name(seed_name):
    return "%s_%s" % (spec_tag(draw(seed_name)), seed_name)


# -----------------------------------------------------------------------------
# Building a case
# -----------------------------------------------------------------------------
def distinct_sample(rng, population, count):
    """count distinct values below population, in random order."""
    count = min(count, population)
    if population <= 1 << 22:
        return rng.permutation(population)[:count].astype(np.uint64)
    chosen = set()
    while len(chosen) < count:
        for value in rng.integers(0, population, size=2 * count, dtype=np.uint64).tolist():
            chosen.add(value)
            if len(chosen) == count:
                break
    return rng.permutation(np.array(sorted(chosen), dtype=np.uint64))


def pick(rng, pool, count, dist):
    kind, exponent = dist
    if kind == "one" or len(pool) == 1:
        return np.full(count, pool[0], dtype=np.uint64)
    if kind == "zipf":
        weights = 1.0 / np.arange(1, len(pool) + 1, dtype=np.float64) ** exponent
        return pool[rng.choice(len(pool), size=count, p=weights / weights.sum())]
    return pool[rng.integers(0, len(pool), size=count)]


def job_nnz(spec_job, cfg):
    kind, value = spec_job["size"]
    return int(value) if kind == "count" else max(1, int(round(value * cfg.window_nnz)))


def draw_indices(b, spec_job, nnz):
    from .cases import sequence_idx
    order = spec_job["order"]
    cmask = spec_job["cmask"]
    extents = spec_job["extents"]
    cmodes, fmodes = jb.mode_sets(order, cmask)
    p_c = jb.extent_product(extents, cmodes)
    p_f = jb.extent_product(extents, fmodes)
    rng = b.rng
    rows = distinct_sample(rng, p_f, max(1, int(round(spec_job["rows"] * max(nnz, 1)))))
    keys = distinct_sample(rng, p_c, max(1, int(round(spec_job["keys"] * max(nnz, 1)))))
    okeys = pick(rng, rows, nnz, spec_job["row_dist"])
    ckeys = pick(rng, keys, nnz, spec_job["key_dist"])
    if spec_job["dup"] and nnz > 1:
        # Copy whole coordinates, so duplicates add
        pairs = max(1, int(nnz * (1.0 - spec_job["dup"])))
        chosen = rng.integers(0, pairs, size=nnz)
        okeys = okeys[:pairs][chosen]
        ckeys = ckeys[:pairs][chosen]
    if spec_job["sort"] == "row":
        order_of = np.argsort(okeys, kind="stable")
        okeys, ckeys = okeys[order_of], ckeys[order_of]
    elif spec_job["sort"] == "key":
        order_of = np.argsort(ckeys, kind="stable")
        okeys, ckeys = okeys[order_of], ckeys[order_of]
    return sequence_idx(order, extents, ckeys, okeys, cmask)


def special_values(rng, job):
    """A few NaN and infinities in B, none of them infinite in E4M3."""
    values = np.array(job.b_values, dtype=np.float64)
    count = max(1, values.size // 200)
    spots = rng.integers(0, values.size, size=count)
    choices = [np.nan] if job.fmt.code == fm.FMT_E4M3 else [np.nan, np.inf, -np.inf]
    flat = values.reshape(-1)
    flat[spots] = rng.choice(choices, size=count)
    job.set_b(job.b_keys, flat.reshape(values.shape))


def build_job(b, spec_job, previous, garbage):
    from .cases import fill_operands, make_job
    if spec_job["share_prev"]:
        idx = previous.idx[b.rng.permutation(previous.nnz)]
    else:
        idx = draw_indices(b, spec_job, job_nnz(spec_job, b.cfg))
    # A reduced job keeps a prefix of its draw
    if spec_job["limit"] is not None:
        idx = idx[:spec_job["limit"]]
    job = make_job(b.rng, spec_job["order"], spec_job["cmask"], spec_job["k"], spec_job["fmt"],
                   len(idx), extents=spec_job["extents"], idx=idx, cin=spec_job["cin"])
    fill_operands(job, b.rng)
    if spec_job["special"] and len(job.b_keys):
        special_values(b.rng, job)
    place(job, b.layout, spec_job["b_pad"], spec_job["c_pad"])
    job.garbage = garbage
    assert jb.check_descriptor(job.fields()) == jb.DESC_OK
    return job


def write_registers(b, values, readback=True):
    for name, (ofs, _) in PART_REGISTERS.items():
        b.csr_wr(ofs, values[name])
        if readback:
            b.csr_rd(ofs, values[name], 0xFFFF)
    b.csr_wr(CSR_PART_CTRL, values["yield"])
    if readback:
        b.csr_rd(CSR_PART_CTRL, values["yield"], 0x1)


def memory_config(b, kind):
    if kind == "slow":
        b.mem_cfg(*SLOW_MEMORY)
    elif kind == "fast":
        b.mem_cfg(*FAST_MEMORY)
    else:
        b.random_mem_cfg()


def run_good(b, head, jobs, cause):
    """Run the ring up to head and check the jobs' completion."""
    b.csr_wr(CSR_RING_HEAD, head % 64)
    b.line("wait_done %d" % max_cycles(jobs, b.cfg))
    b.csr_rd(CSR_STATUS, STATUS_INIT | (cause << 4), 0xF7)
    b.csr_rd(CSR_RING_TAIL, head % 64, 0x3F)
    b.csr_rd(CSR_IRQ_STATUS, 0x1, 0x3)
    b.csr_wr(CSR_IRQ_STATUS, 0x3)


def trigger_in_job(b, job, where):
    """Wait until the job reads its first index line or B, then a few cycles more."""
    if where == "coord":
        low, high = job.idx_base[0], job.idx_base[0] + 4 * job.nnz
        count = 1
    else:
        lines = b.cfg.b_lines(job.k, job.fmt.nbytes)
        keys = len(np.unique(job.ckeys()))
        low, high = job.b_base, job.b_end()
        count = int(b.rng.integers(1, max(1, keys * lines // 2) + 1))
    b.line("wait_rd %016x %016x %d %d" % (low, high, count, max_cycles([job], b.cfg)))
    extra = int(b.rng.integers(0, 100))
    if extra:
        b.line("wait %d" % extra)


def plant_index_error(b, job):
    position = int(b.rng.integers(0, job.nnz))
    mode = int(b.rng.integers(0, job.order))
    extent = job.extents[mode]
    if b.rng.random() < 0.5 or extent == (1 << 32) - 1:
        value = extent if extent < (1 << 32) else (1 << 32) - 1
    else:
        value = int(b.rng.integers(extent, 1 << 32))
    job.idx[position, mode] = value
    job.bad_nnz = position
    job.fail(jb.CAUSE_INDEX, mode)
    return position, mode


def plant_axi_error(b, job, stream, resp):
    """Error range of one line of the stream; returns the script line and ERR_ADDR rule."""
    cause, detail = AXI_STREAMS[stream]
    rng = b.rng
    window = None
    if stream == "rd_desc":
        low, high = job.desc_addr, job.desc_addr + jb.DESC_BYTES
        job.fail(cause, detail, "untouched")
    elif stream == "rd_coord":
        spans = job.array_spans()
        base, size = spans[int(rng.integers(0, len(spans)))]
        low = base + LINE_BYTES * int(rng.integers(0, -(-size // LINE_BYTES)))
        high = low + LINE_BYTES
        job.fail(cause, detail)
    elif stream == "rd_row":
        key = job.ckeys()[int(rng.integers(0, job.nnz))]
        lines = b.cfg.b_lines(job.k, job.fmt.nbytes)
        low = job.b_addr(key) + LINE_BYTES * int(rng.integers(0, lines))
        high = low + LINE_BYTES
        job.fail(cause, detail)
    elif stream in ("rd_merge", "wr_merge"):
        row = job.okeys()[int(rng.integers(0, job.nnz))]
        low = job.c_addr(row) + LINE_BYTES * int(rng.integers(0, b.cfg.c_lines(job.k)))
        high = low + LINE_BYTES
        job.fail(cause, detail)
    else:
        low, high = job.desc_addr, job.desc_addr + LINE_BYTES
        # C is complete before the status write, which fails
        job.status_values = [job.status_init]
        job.c_check = "exact"
    command = "err_wr" if stream.startswith("wr_") else "err_rd"
    if stream not in ("rd_desc", "wr_status"):
        window = (low - 64 * LINE_BYTES, high)
    return "%s %016x %016x %d" % (command, low, high, resp), cause, detail, window


def corrupt_descriptor(b, job, field):
    """Corrupt one field, falling back to ORDER where the job cannot fail the check."""
    from .cases import DESC_ERRORS, corrupt
    try:
        corrupt(job, field)
    except AssertionError:
        job.overrides = {}
        field = "order"
        corrupt(job, field)
    job.fail(jb.CAUSE_DESC, DESC_ERRORS[field], "untouched")
    return DESC_ERRORS[field]


def build_case(spec):
    def build(b):
        b.rng = np.random.default_rng(spec["seed"])
        b.layout = Layout(b.rng)
        event = spec["event"]
        event_job = event["job"] if event else None
        jobs = []
        previous = None
        for number, spec_job in enumerate(spec["jobs"]):
            bad = number == event_job and event["kind"] in ("index", "desc")
            job = build_job(b, spec_job, previous, spec["garbage"] and not bad)
            jobs.append(job)
            previous = job
        level = None
        if spec["registers"]:
            level = spec["registers"]["c_level"]
            for job in jobs:
                job.c_level = level
        b.new_ring()
        if event is None:
            run_plain(b, spec, jobs, level)
        else:
            run_event(b, spec, jobs, level)
    return build


def start(b, spec, level):
    memory_config(b, spec["memory"])
    if spec["registers"]:
        write_registers(b, spec["registers"])
        b.csr_wr(CSR_WIN_CTRL, level)
        b.csr_rd(CSR_WIN_CTRL, level, 0xF)
    b.start_ring()


def run_plain(b, spec, jobs, level):
    for job in jobs:
        b.add_job(job)
    start(b, spec, level)
    if spec["mid_registers"] and jobs[0].nnz:
        # PART writes during a job reach a later window, and C does not depend on them
        b.csr_wr(CSR_RING_HEAD, len(jobs))
        b.line("wait_rd %016x %016x 1 %d" % (jobs[0].b_base, jobs[0].b_end(),
                                             max_cycles(jobs[:1], b.cfg)))
        write_registers(b, spec["mid_registers"], readback=False)
    run_good(b, len(jobs), jobs, 0)
    b.csr_rd(CSR_ERR_CAUSE, 0)
    b.read_counters(jobs[-1])
    b.finish()


def good_tail(b, jobs, after):
    """Jobs after the event, or one good job when the event hit the last."""
    from .cases import plain_job
    tail = jobs[after:]
    if not tail:
        extra = plain_job(b, "fp32", 24, 150)
        extra.c_level = jobs[0].c_level
        tail = [extra]
    return tail


def run_event(b, spec, jobs, level):
    event = spec["event"]
    number = event["job"]
    kind = event["kind"]
    bad = jobs[number]
    tail = good_tail(b, jobs, number + 1)
    if kind == "reset":
        for job in jobs[:number + 1]:
            b.add_job(job)
        b.new_ring("second", high=True)
        for job in tail:
            job.c_level = 4
            b.add_job(job, ring="second")
    else:
        for job in jobs[:number + 1] + tail:
            b.add_job(job)
    # Faults are planted once every job sits in memory, except where the
    # descriptor itself or an index array must change
    plan = None
    if kind == "index":
        position, mode = plant_index_error(b, bad)
        bad.write_arrays(b.mem)
        plan = (jb.CAUSE_INDEX, mode, position)
    elif kind == "desc":
        detail = corrupt_descriptor(b, bad, event["field"])
        b.mem.write(bad.desc_addr, bad.descriptor(b.rng))
        plan = (jb.CAUSE_DESC, detail, 0)
    start(b, spec, level)
    if number:
        run_good(b, number, jobs[:number], 0)
    if kind == "axi":
        stream = event["stream"]
        if bad.nnz == 0 and stream not in ("rd_desc", "wr_status"):
            stream = "rd_desc"
        command, cause, detail, window = plant_axi_error(b, bad, stream, event["resp"])
        b.line(command)
        b.csr_wr(CSR_RING_HEAD, number + 1)
        err_addr = bad.desc_addr if window is None else None
        b.expect_error(cause, detail, [bad], err_addr=err_addr, resp=event["resp"],
                       addr_window=window, tail=number + 1)
        b.line("err_clear")
        final_cause = cause
    elif kind in ("index", "desc"):
        cause, detail, position = plan
        b.csr_wr(CSR_RING_HEAD, number + 1)
        err_addr = bad.desc_addr if kind == "desc" else 0
        b.expect_error(cause, detail, [bad], err_addr=err_addr, err_nnz=position,
                       tail=number + 1)
        final_cause = cause
    elif kind == "abort":
        # An abort that meets the status write leaves the word DONE
        bad.status_values = [jb.status_error(jb.CAUSE_ABORT, 0), jb.status_done()]
        bad.c_check = "loose"
        b.csr_wr(CSR_RING_HEAD, number + 1)
        trigger_in_job(b, bad, spec["jobs"][number]["trigger"])
        b.line("abort")
        b.line("wait_irq %d" % max_cycles([bad], b.cfg))
        b.csr_rd(CSR_STATUS, 0x2 | (jb.CAUSE_ABORT << 4), 0xF3)
        b.csr_rd(CSR_ERR_CAUSE, jb.CAUSE_ABORT, 0xFF0F)
        b.csr_rd(CSR_ERR_ADDR_LO, 0)
        b.csr_rd(CSR_ERR_ADDR_HI, 0)
        b.csr_rd(CSR_ERR_NNZ, 0)
        b.csr_rd(CSR_RING_TAIL, number + 1, 0x3F)
        b.csr_rd(CSR_IRQ_STATUS, 0x2, 0x2)
        b.csr_wr(CSR_IRQ_STATUS, 0x3)
        final_cause = jb.CAUSE_ABORT
    else:
        bad.c_check = "loose"
        bad.status_values = [bad.status_init, jb.status_done()]
        b.csr_wr(CSR_RING_HEAD, number + 1)
        trigger_in_job(b, bad, spec["jobs"][number]["trigger"])
        b.line("reset %d" % int(b.rng.integers(1, 20)))
        b.csr_rd(CSR_ID, 0x44534B54)
        b.csr_rd(CSR_STATUS, 0, 0x3)
        b.csr_rd(CSR_RING_TAIL, 0, 0x3F)
        b.csr_rd(CSR_CTRL, 0, 0x7)
        b.csr_rd(CSR_IRQ_STATUS, 0, 0x3)
        b.start_ring("second")
        run_good(b, len(tail), tail, 0)
        b.csr_rd(CSR_ERR_CAUSE, 0)
        b.read_counters(tail[-1])
        b.finish()
        return
    b.resume()
    run_good(b, number + 1 + len(tail), tail, final_cause)
    b.csr_rd(CSR_ERR_CAUSE, 0)
    b.read_counters(tail[-1])
    b.finish()


# -----------------------------------------------------------------------------
# Registry
# -----------------------------------------------------------------------------
# Failing draws cut down to the smallest job that still fails, each with the
# draw it came from. They stay in the registry as known issues.
REDUCED = {
    "rand_min_fp32_o2_k16_decerr_wr_status_icy_orchid": (
        "icy_orchid", {"registers": None},
        {0: {"order": 2, "cmask": 0b01, "extents": [4, 4], "k": 16, "fmt": "fp32",
             "cin": True, "size": ["count", 1], "rows": 1.0, "keys": 1.0,
             "row_dist": ["uniform", 0.0], "key_dist": ["uniform", 0.0],
             "b_pad": 0, "c_pad": 0}}),
    "rand_min_fp32_o4_k256_level1_issue_bound_young_island": (
        "young_island",
        {"mid_registers": None,
         "registers": {"alpha": 0x0100, "lcut": 0x0100, "lbal": 0x0004, "budget": 0x2000,
                       "cap": 0x0126, "move_cost": 0x0400, "yield": 0, "c_level": 1}},
        {0: {"limit": 80, "fmt": "fp32", "cin": True, "b_pad": 0, "c_pad": 0}}),
}


def reduced_spec(seed_name, changes, jobs):
    """The draw of seed_name with the listed jobs kept and changed."""
    spec = draw(seed_name)
    spec.update(changes)
    kept = sorted(jobs)
    spec["jobs"] = [dict(spec["jobs"][number], **jobs[number]) for number in kept]
    if spec["event"]:
        spec["event"] = dict(spec["event"], job=kept.index(spec["event"]["job"]))
    return spec


def random_cases(count, start=0):
    """(name, build, note) of count drawn cases."""
    cases = []
    for seed_name in seed_names(count, start):
        spec = draw(seed_name)
        cases.append(("%s_%s" % (spec_tag(spec), seed_name), build_case(spec),
                      "random draw %s" % seed_name))
    return cases


def reduced_cases():
    return [(name, build_case(reduced_spec(*entry)), "reduced from the draw %s" % entry[0])
            for name, entry in REDUCED.items()]


def case_by_name(name):
    """Build function of a drawn case, found from the seed name at its end."""
    words = name.split("_")
    if len(words) < 3 or words[0] != "rand":
        return None
    seed_name = "_".join(words[-2:])
    if words[-2] not in SEED_FIRST or words[-1] not in SEED_SECOND:
        return None
    spec = draw(seed_name)
    if "%s_%s" % (spec_tag(spec), seed_name) != name:
        return None
    return build_case(spec)
