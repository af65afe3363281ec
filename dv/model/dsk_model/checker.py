# =============================================================================
# checker.py : compare dumps and counters with the model
# =============================================================================

import json
import os
import re

import numpy as np

from . import formats as fm
from . import job as jb
from .build import (COUNTERS, CSR_CNT_BASE, CSR_ERR_ADDR_HI, CSR_ERR_ADDR_LO,
                    IDLE_COUNTERS)
from .memory import LINE_BYTES, Memory, line_of, line_range

# FP32 results at or above this magnitude round to infinity
FP32_OVERFLOW = (2.0 - 2.0 ** -24) * 2.0 ** 127

CSR_LINE = re.compile(r"\bCSR\s+(?:0x)?([0-9a-fA-F]+)\s+(?:0x)?([0-9a-fA-F]+)\b")
WRITE_LINE = re.compile(r"\bMEMWR\s+([0-9a-fA-F]{16})\s+([0-9a-fA-F]{128})\s+([0-9a-fA-F]{16})\b")


class Miss:
    def __init__(self, job, row, feature, expected, actual, bound, what):
        self.job = job
        self.row = row
        self.feature = feature
        self.expected = expected
        self.actual = actual
        self.bound = bound
        self.what = what


def compare_float(expected, actual, bound):
    """Element-wise pass flags for FP32 results against the float64 reference."""
    with np.errstate(invalid="ignore", over="ignore"):
        nan_expected = np.isnan(expected)
        inf_expected = np.isinf(expected)
        finite = ~nan_expected & ~inf_expected
        within = np.isfinite(actual) & (np.abs(actual - expected) <= bound)
        overflow = (np.abs(expected) + bound >= FP32_OVERFLOW) & np.isinf(actual) \
            & (np.sign(actual) == np.sign(expected))
        good = np.where(nan_expected, np.isnan(actual),
                        np.where(inf_expected, actual == expected, within | overflow))
    return good & (finite | nan_expected | inf_expected)


def float_bound(expected, magnitude, count):
    return jb.error_bound(expected, magnitude, (count + 2)[:, None])


class Checker:
    def __init__(self, folder):
        self.folder = folder
        self.misses = []
        self.notes = []
        self.figures = []
        self.elements = 0
        self.relaxed = 0
        self.relaxed_wide = 0
        self.words = 0

    # -------------------------------------------------------------------------
    # Inputs
    # -------------------------------------------------------------------------
    def path(self, name):
        return os.path.join(self.folder, name)

    def fail(self, what, job="-", row="-", feature="-", expected="-", actual="-", bound="-"):
        self.misses.append(Miss(job, row, feature, expected, actual, bound, what))

    def load(self):
        with open(self.path("expect.json")) as src:
            self.expect = json.load(src)
        self.case = self.expect["case"]
        self.initial = Memory.load_hex(self.path("mem.hex"))
        with open(self.path("script.txt")) as src:
            for text in src:
                fields = text.split()
                if fields and fields[0] == "mem":
                    self.initial.merge(Memory.load_hex(self.path(fields[1])))
        self.final = Memory()
        self.dumped = set()
        for dump in self.expect["dumps"]:
            name = self.path(dump["file"])
            if not os.path.exists(name):
                self.fail("dump file %s missing" % dump["file"])
                continue
            got = Memory.load_hex(name)
            for addr in line_range(dump["addr"], dump["bytes"]):
                if not got.has_line(addr):
                    self.fail("line %016x absent from %s" % (addr, dump["file"]))
                    continue
                self.final.lines[addr] = got.lines[addr]
                self.dumped.add(addr)
        self.csr = {}
        self.writes = {}
        traced = {entry["addr"] for entry in self.expect.get("order_rows", [])}
        self.log_found = os.path.exists(self.path("sim.log"))
        if self.log_found:
            with open(self.path("sim.log"), errors="replace") as src:
                for text in src:
                    match = CSR_LINE.search(text)
                    if match:
                        self.csr[int(match.group(1), 16)] = int(match.group(2), 16)
                        continue
                    match = WRITE_LINE.search(text)
                    if match and int(match.group(1), 16) in traced:
                        data = bytes.fromhex(match.group(2))[::-1]
                        self.writes.setdefault(int(match.group(1), 16), []).append(data)
        else:
            self.fail("sim.log missing")

    # -------------------------------------------------------------------------
    # Memory contents
    # -------------------------------------------------------------------------
    def claim(self, claimed, addr, nbytes):
        for line in line_range(addr, nbytes):
            mask = claimed.setdefault(line, np.zeros(LINE_BYTES, dtype=bool))
            low = max(addr, line) - line
            high = min(addr + nbytes, line + LINE_BYTES) - line
            mask[low:high] = True

    def row_words(self, job, rows):
        words = np.zeros((len(rows), job["k"]), dtype=np.uint32)
        present = np.ones(len(rows), dtype=bool)
        for pos, row in enumerate(rows):
            addr = job["c_base"] + int(row) * job["c_stride"]
            lines = line_range(addr, 4 * job["k"])
            if not all(line in self.dumped for line in lines):
                present[pos] = False
                continue
            words[pos] = np.frombuffer(self.final.read(addr, 4 * job["k"]), dtype="<u4")
        return words, present

    def check_job(self, job, claimed):
        number = job["job"]
        status_addr = job["desc_addr"] + 0x0C
        self.claim(claimed, status_addr, 4)
        if line_of(status_addr) not in self.dumped:
            self.fail("status line not dumped", number)
        else:
            status = self.final.read_u32(status_addr)
            allowed = job["status"]["values"]
            if status not in allowed:
                self.fail("status word", number, expected=" or ".join("%08x" % v for v in allowed),
                          actual="%08x" % status)
        if job["c_check"] == "untouched":
            return
        data = np.load(self.path(job["expect_file"]))
        rows = data["rows"]
        for row in rows:
            self.claim(claimed, job["c_base"] + int(row) * job["c_stride"], 4 * job["k"])
        if job["c_check"] == "loose":
            return
        words, present = self.row_words(job, rows)
        for pos in np.nonzero(~present)[0]:
            self.fail("C row not dumped", number, int(rows[pos]))
        fmt = fm.fmt_of(job["format"])
        expected = data["value"]
        actual = fm.acc_decode(words, fmt)
        self.elements += int(present.sum()) * job["k"]
        if fmt.is_int:
            good = actual == expected
            bound = None
        else:
            bound = float_bound(expected, data["magnitude"], data["count"])
            good = compare_float(expected, actual, bound)
            tight = jb.gamma((data["count"] + 2)[:, None]) * data["magnitude"]
            with np.errstate(invalid="ignore"):
                loose = good & (np.abs(actual - expected) > tight) & present[:, None]
                self.relaxed += int(loose.sum())
                literal = np.abs(expected) < fm.FP32_MIN_SUBNORMAL
                self.relaxed_wide += int((loose & ~literal).sum())
        bad = ~good & present[:, None]
        for pos, feature in zip(*np.nonzero(bad)):
            exp_value = expected[pos, feature]
            act_value = actual[pos, feature]
            if fmt.is_int:
                self.fail("C element", number, int(rows[pos]), int(feature),
                          "%d" % exp_value, "%d" % act_value, "exact")
            else:
                self.fail("C element", number, int(rows[pos]), int(feature),
                          "%.9g" % exp_value, "%.9g (%08x)" % (act_value, words[pos, feature]),
                          "%.3g" % bound[pos, feature])

    def region_of(self, addr):
        """Name the job region holding an address, for miss lines."""
        for job in self.expect["jobs"]:
            if job["desc_addr"] <= addr < job["desc_addr"] + jb.DESC_BYTES:
                return job["job"], "descriptor byte %d" % (addr - job["desc_addr"]), "-", "-"
            if job["c_base"] <= addr < job["c_end"]:
                row, ofs = divmod(addr - job["c_base"], job["c_stride"])
                word = ofs // 4
                what = "C padding" if word >= job["k"] else "C row not reached"
                return job["job"], what, row, word
            if job["b_base"] <= addr < job["b_end"]:
                return job["job"], "B", "-", "-"
            for base, size in job["arrays"]:
                if base <= addr < base + size:
                    return job["job"], "index or value array", "-", "-"
        return "-", "unchanged memory", "-", "-"

    def check_memory(self, claimed):
        for addr in sorted(self.dumped):
            got = self.final.lines[addr]
            want = self.initial.lines.get(addr)
            if want is None:
                want = np.zeros(LINE_BYTES, dtype=np.uint8)
            mask = claimed.get(addr)
            differ = got != want
            if mask is not None:
                differ &= ~mask
            self.words += LINE_BYTES // 4
            if not differ.any():
                continue
            for word in sorted(set(np.nonzero(differ)[0] // 4)):
                waddr = addr + 4 * word
                job, what, row, feature = self.region_of(waddr)
                self.fail("%s at %016x" % (what, waddr), job, row, feature,
                          want[4 * word:4 * word + 4][::-1].tobytes().hex(),
                          got[4 * word:4 * word + 4][::-1].tobytes().hex())

    # -------------------------------------------------------------------------
    # Counters and registers
    # -------------------------------------------------------------------------
    def counter(self, index):
        low = self.csr.get(CSR_CNT_BASE + 8 * index)
        high = self.csr.get(CSR_CNT_BASE + 8 * index + 4)
        if low is None or high is None:
            return None
        return high << 32 | low

    def check_counters(self):
        record = self.expect.get("counters")
        if not record:
            return
        values = {}
        for index, name in enumerate(COUNTERS):
            value = self.counter(index)
            if value is None:
                self.fail("counter %s not in sim.log" % name)
            values[name] = value
        if any(value is None for value in values.values()):
            return
        self.counters = values
        config = self.expect["config"]
        lanes = config["lanes"] * config["n_clusters"]
        limits = record["limits"]
        if values["CLOSE_HASH"] == 0:
            for name in ("WINDOWS", "WIN_KEYS", "MERGES", "CLOSE_NNZ", "CLOSE_BCAP", "CLOSE_CCAP"):
                low, high = limits[name]
                if not low <= values[name] <= high:
                    self.fail("counter %s" % name, expected="%d..%d" % (low, high),
                              actual="%d" % values[name])
        else:
            self.notes.append("%d windows closed on a full hash set, window counters not compared"
                              % values["CLOSE_HASH"])
        if values["B_ROWS"] < record["b_rows_min"]:
            self.fail("counter B_ROWS below distinct keys", expected=">= %d" % record["b_rows_min"],
                      actual="%d" % values["B_ROWS"])
        if values["B_LINES"] != values["B_ROWS"] * record["b_lines_per_row"]:
            self.fail("counter B_LINES", expected="%d" % (values["B_ROWS"] * record["b_lines_per_row"]),
                      actual="%d" % values["B_LINES"])
        low, high = record["lane_busy"]
        if not low <= values["LANE_BUSY"] <= high:
            self.fail("counter LANE_BUSY", expected="%d..%d" % (low, high),
                      actual="%d" % values["LANE_BUSY"])
        if values["ACTIVE"] > values["CYCLES"]:
            self.fail("counter ACTIVE above CYCLES", expected="<= %d" % values["CYCLES"],
                      actual="%d" % values["ACTIVE"])
        if values["LANE_BUSY"] > values["ACTIVE"] * lanes:
            self.fail("counter LANE_BUSY above ACTIVE x lanes",
                      expected="<= %d" % (values["ACTIVE"] * lanes), actual="%d" % values["LANE_BUSY"])
        self.check_traffic(values, record, config)
        self.check_moves(values, record)
        self.measure(values, record, lanes, config)

    def check_traffic(self, values, record, config):
        """Read beats, idle split and liveness of the counters added with residency."""
        if "rd_beats_fixed" not in record:
            return
        clusters = config["n_clusters"]
        if values["B_ROWS"] > values["WIN_KEYS"]:
            self.fail("counter B_ROWS above WIN_KEYS (a B row is fetched once per window)",
                      expected="<= %d" % values["WIN_KEYS"], actual="%d" % values["B_ROWS"])
        floor = record["rd_beats_fixed"] + values["B_LINES"] \
            + values["MERGES"] * record["c_lines_per_row"]
        if values["RD_BEATS"] < floor:
            self.fail("counter RD_BEATS below descriptor, arrays, B lines and merge reads",
                      expected=">= %d" % floor, actual="%d" % values["RD_BEATS"])
        idle = sum(values[name] for name in IDLE_COUNTERS)
        span = values["ACTIVE"] * clusters
        if idle > span:
            self.fail("idle counters above ACTIVE x N_CLUSTERS", expected="<= %d" % span,
                      actual="%d" % idle)
        elif values["LANE_BUSY"] > (span - idle) * config["lanes"]:
            self.fail("counter LANE_BUSY above lanes x busy cluster-cycles",
                      expected="<= %d" % ((span - idle) * config["lanes"]),
                      actual="%d" % values["LANE_BUSY"])
        if record["nnz"] == 0:
            return
        # Work happened, so these cannot read zero. The last merge's write
        # response comes after every queue has emptied, which is IDLE_WINDOW.
        for name in ("ACTIVE", "RD_BEATS", "MERGES", "IDLE_WINDOW"):
            if values[name] == 0:
                self.fail("counter %s reads zero after a job with nonzeros" % name,
                          expected="> 0", actual="0")
        if record["distinct_rows"] > record["c_rows_total"] \
                and values["C_EVICT"] + values["C_MOVE"] == 0:
            self.fail("C_EVICT and C_MOVE read zero while the job's rows exceed the "
                      "accumulator rows", expected="> 0 with %d rows over %d slots"
                      % (record["distinct_rows"], record["c_rows_total"]), actual="0")

    def check_moves(self, values, record):
        """C_MOVE in cases built to move rows, beside the model's prediction."""
        moves = record.get("c_move")
        if not moves:
            return
        if values["C_MOVE"] < moves["required"]:
            self.fail("counter C_MOVE reads zero where the model moves rows whose "
                      "placement it predicts", expected=">= %d" % moves["required"],
                      actual="%d" % values["C_MOVE"])
        if moves.get("exact_job") and values["C_MOVE"] != moves["model_moves"]:
            self.fail("counter C_MOVE differs from the model in a job whose every window "
                      "is exactly predicted", expected="%d" % moves["model_moves"],
                      actual="%d" % values["C_MOVE"])
        # Every partial ends in one drain: a victim, a move or the end of the
        # job, and each row has at most one partial left at the end
        final = values["MERGES"] - values["C_EVICT"] - values["C_MOVE"]
        rows = record["distinct_rows"]
        if not rows - values["C_EVICT"] <= final <= rows:
            self.fail("MERGES - C_EVICT - C_MOVE outside the rows left at the end of the job",
                      expected="%d..%d" % (max(rows - values["C_EVICT"], 0), rows),
                      actual="%d" % final)
        if values["C_MOVE"] > moves["upper"]:
            self.fail("counter C_MOVE above the rows that an earlier window held",
                      expected="<= %d" % moves["upper"], actual="%d" % values["C_MOVE"])
        self.figures.append(
            "C_MOVE %d, model moves %d in %d windows, %d of them in the %d exactly predicted "
            "windows and %d settled at every stop point of the next, model evictions %d, "
            "C_EVICT %d"
            % (values["C_MOVE"], moves["model_moves"], moves["windows"], moves["exact_moves"],
               moves["exact_windows"], moves.get("settled_moves", 0), moves["model_evictions"],
               values["C_EVICT"])
            + (" (model without YIELD and at the registers written before the job)"
               if moves.get("registers_change") else ""))

    def measure(self, values, record, lanes, config):
        measure = self.expect.get("measure")
        busy = values["LANE_BUSY"] / (values["ACTIVE"] * lanes) if values["ACTIVE"] else 0.0
        if values["CLOSE_HASH"] == 0:
            keys = record["window_key_sum"]
            source = "model windows"
        else:
            keys = values["WIN_KEYS"]
            source = "WIN_KEYS counter"
        reads = values["B_ROWS"] / keys if keys else 0.0
        self.figures.append("MAC busy %.4f (LANE_BUSY %d, ACTIVE %d)"
                            % (busy, values["LANE_BUSY"], values["ACTIVE"]))
        self.figures.append("B reads %.4f x window keys (B_ROWS %d, keys %d from %s)"
                            % (reads, values["B_ROWS"], keys, source))
        if "RD_BEATS" in values:
            self.report_traffic(values, record, config, reads, bool(measure))
        if not measure:
            return
        if measure["targets"]:
            if busy < measure["mac_busy_min"]:
                self.fail("target MAC busy", expected=">= %.2f" % measure["mac_busy_min"],
                          actual="%.4f" % busy)
            if reads > measure["b_reads_max"]:
                self.fail("target B reads", expected="<= %.2f" % measure["b_reads_max"],
                          actual="%.4f" % reads)
        else:
            self.notes.append("reduced tensor: figures reported, targets apply to the full tensor")

    def report_traffic(self, values, record, config, reads, perf):
        active = values["ACTIVE"]
        span = active * config["n_clusters"]
        util = values["RD_BEATS"] / active if active else 0.0
        self.figures.append("read port %.4f beats per cycle (RD_BEATS %d)"
                            % (util, values["RD_BEATS"]))
        split = ", ".join("%s %.4f" % (name, values[name] / span if span else 0.0)
                          for name in IDLE_COUNTERS)
        self.figures.append("idle of ACTIVE x N_CLUSTERS: %s" % split)
        win_reads = values["B_ROWS"] / values["WIN_KEYS"] if values["WIN_KEYS"] else 0.0
        self.figures.append("B_ROWS %d over WIN_KEYS %d = %.4f (target 1.15), over model "
                            "window keys %.4f" % (values["B_ROWS"], values["WIN_KEYS"],
                                                  win_reads, reads))
        self.figures.append("MERGES %d, C_EVICT %d, C_MOVE %d"
                            % (values["MERGES"], values["C_EVICT"], values["C_MOVE"]))
        model = record.get("model_traffic")
        if model:
            self.figures.append(
                "model ceiling %.4f (compute %.0f cycles over %d read beats, C level %d, "
                "C %s, B %s; model merges %d, evictions %d, moves %d, B fetches %d)"
                % (model["ceiling"], model["compute_cycles"], model["read_beats"],
                   model["c_level"], model["c_policy"], model["b_policy"], model["merges"],
                   model["evictions"], model["moves"], model["b_fetches"]))
        elif perf:
            self.fail("model read-beat ceiling missing from expect.json")

    def check_order(self):
        """Each merge of a traced row leaves a window prefix of its sum, in window order."""
        for entry in self.expect.get("order_rows", []):
            fmt = fm.fmt_of(entry["format"])
            width = entry["width"]
            prefixes = entry["prefixes"]
            seen = self.writes.get(entry["addr"], [])
            if not seen:
                self.fail("no C write traced for the row", entry["job"], entry["row"])
                continue
            reached = -1
            for number, data in enumerate(seen):
                words = np.frombuffer(data[:4 * width], dtype="<u4")
                actual = fm.acc_decode(words, fmt).astype(np.float64)
                match = None
                for position, prefix in enumerate(prefixes):
                    expected = np.asarray(prefix["value"])
                    bound = np.asarray(prefix["bound"])
                    if fmt.is_int:
                        good = actual == expected
                    else:
                        good = compare_float(expected, actual, bound)
                    if good.all():
                        match = position
                # A value can only match the prefix after the one already reached
                if match is None:
                    self.fail("merge %d of the row matches no window prefix" % number,
                              entry["job"], entry["row"], "-",
                              " or ".join("w%d" % p["window"] for p in prefixes),
                              "%.9g" % actual[0])
                    break
                if match <= reached:
                    self.fail("merge %d of the row out of window order" % number, entry["job"],
                              entry["row"], "-", "after window %d" % prefixes[reached]["window"],
                              "window %d" % prefixes[match]["window"])
                    break
                reached = match
            else:
                if reached != len(prefixes) - 1:
                    self.fail("last merge of the row is not the whole sum", entry["job"],
                              entry["row"], "-", "window %d" % prefixes[-1]["window"],
                              "window %d" % prefixes[reached]["window"])
            self.order_checked = getattr(self, "order_checked", 0) + 1
            self.order_merges = getattr(self, "order_merges", 0) + len(seen)

    def check_registers(self):
        for check in self.expect.get("csr_checks", []):
            if check["check"] == "err_addr":
                low = self.csr.get(CSR_ERR_ADDR_LO)
                high = self.csr.get(CSR_ERR_ADDR_HI)
                if low is None or high is None:
                    self.fail("ERR_ADDR not in sim.log")
                    continue
                addr = high << 32 | low
                if addr % LINE_BYTES or not check["low"] < addr + LINE_BYTES \
                        or not addr < check["high"]:
                    self.fail("ERR_ADDR", expected="burst meeting %016x..%016x"
                              % (check["low"] + 64 * LINE_BYTES, check["high"]),
                              actual="%016x" % addr)

    # -------------------------------------------------------------------------
    # Run
    # -------------------------------------------------------------------------
    def run(self):
        try:
            self.load()
        except (OSError, ValueError, KeyError) as error:
            self.fail("cannot read case: %s" % error)
            return self.misses
        claimed = {}
        for job in self.expect["jobs"]:
            self.check_job(job, claimed)
        self.check_memory(claimed)
        if self.log_found:
            self.check_counters()
            self.check_registers()
            self.check_order()
        return self.misses

    def report(self, out):
        case = getattr(self, "case", os.path.basename(self.folder.rstrip("/")))
        for miss in self.misses:
            out.write("MISS case=%s job=%s row=%s feature=%s expected=%s actual=%s bound=%s : %s\n"
                      % (case, miss.job, miss.row, miss.feature, miss.expected, miss.actual,
                         miss.bound, miss.what))
        out.write("checked %d C elements, %d memory words\n" % (self.elements, self.words))
        if self.relaxed:
            out.write("relaxed %d elements below the FP32 normal range, %d of them above the "
                      "smallest subnormal\n" % (self.relaxed, self.relaxed_wide))
        if getattr(self, "order_checked", 0):
            out.write("merge order checked on %d rows, %d merges\n"
                      % (self.order_checked, self.order_merges))
        for figure in self.figures:
            out.write("FIGURE %s\n" % figure)
        for note in self.notes + self.expect.get("notes", []) if hasattr(self, "expect") else self.notes:
            out.write("NOTE %s\n" % note)
        if self.misses:
            out.write("CHECK FAIL %d misses\n" % len(self.misses))
        else:
            out.write("CHECK PASS\n")
        return 1 if self.misses else 0
