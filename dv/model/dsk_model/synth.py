# =============================================================================
# synth.py : model-made dumps and log for checker self-tests
# =============================================================================

import json
import os

import numpy as np

from . import formats as fm
from .build import COUNTERS, CSR_CNT_BASE, CSR_ERR_ADDR_HI, CSR_ERR_ADDR_LO
from .memory import Memory, line_range


def synthesize(folder):
    """Write the dumps and sim.log a correct design would leave."""
    with open(os.path.join(folder, "expect.json")) as src:
        expect = json.load(src)
    mem = Memory.load_hex(os.path.join(folder, "mem.hex"))
    with open(os.path.join(folder, "script.txt")) as src:
        for text in src:
            fields = text.split()
            if fields and fields[0] == "mem":
                mem.merge(Memory.load_hex(os.path.join(folder, fields[1])))
    for job in expect["jobs"]:
        mem.write(job["desc_addr"] + 0x0C, int(job["status"]["values"][0]).to_bytes(4, "little"))
        if job["c_check"] != "exact":
            continue
        data = np.load(os.path.join(folder, job["expect_file"]))
        words = fm.acc_encode(data["value"], job["format"])
        for row, row_words in zip(data["rows"], words):
            mem.write(job["c_base"] + int(row) * job["c_stride"], row_words.astype("<u4").tobytes())
    for dump in expect["dumps"]:
        mem.save_hex(os.path.join(folder, dump["file"]), line_range(dump["addr"], dump["bytes"]))

    log = ["synthetic log"]
    record = expect.get("counters")
    if record:
        config = expect["config"]
        lanes = config["lanes"] * config["n_clusters"]
        values = {name: low for name, (low, _) in record["limits"].items()}
        values["B_ROWS"] = record["window_key_sum"]
        values["B_LINES"] = values["B_ROWS"] * record["b_lines_per_row"]
        values["LANE_BUSY"] = record["lane_busy"][0]
        values["ACTIVE"] = -(-values["LANE_BUSY"] * 10 // (7 * lanes))
        values["CYCLES"] = values["ACTIVE"] + 5000
        if "rd_beats_fixed" in record:
            values["RD_BEATS"] = record["rd_beats_fixed"] + values["B_LINES"] \
                + values["MERGES"] * record["c_lines_per_row"]
            span = values["ACTIVE"] * config["n_clusters"]
            busy = -(-values["LANE_BUSY"] // config["lanes"])
            values["IDLE_WINDOW"] = max(span - busy, 1 if record["nnz"] else 0)
            if record["distinct_rows"] > record["c_rows_total"]:
                values["C_EVICT"] = values["MERGES"] - record["distinct_rows"] + 1
        if "c_move" in record:
            moves = record["c_move"]
            values["C_MOVE"] = moves["model_moves"] if moves["exact_job"] else moves["required"]
            values["MERGES"] = record["distinct_rows"] + values["C_MOVE"] \
                + values.get("C_EVICT", 0)
            if "rd_beats_fixed" in record:
                values["RD_BEATS"] = record["rd_beats_fixed"] + values["B_LINES"] \
                    + values["MERGES"] * record["c_lines_per_row"]
        for index, name in enumerate(COUNTERS):
            value = values.get(name, 0)
            log.append("CSR %03x %08x" % (CSR_CNT_BASE + 8 * index, value & 0xFFFFFFFF))
            log.append("CSR %03x %08x" % (CSR_CNT_BASE + 8 * index + 4, value >> 32))
    # One merge per traced row, holding the whole sum
    for entry in expect.get("order_rows", []):
        words = fm.acc_encode(np.asarray([entry["prefixes"][-1]["value"]]), entry["format"])
        line = np.zeros(16, dtype="<u4")
        line[:entry["width"]] = words[0]
        log.append("MEMWR %016x %s %016x" % (entry["addr"], line.tobytes()[::-1].hex(),
                                               (1 << (4 * entry["width"])) - 1))
    for check in expect.get("csr_checks", []):
        if check["check"] == "err_addr":
            addr = check["high"] - 64
            log.append("CSR %03x %08x" % (CSR_ERR_ADDR_LO, addr & 0xFFFFFFFF))
            log.append("CSR %03x %08x" % (CSR_ERR_ADDR_HI, addr >> 32))
    with open(os.path.join(folder, "sim.log"), "w") as out:
        out.write("\n".join(log) + "\n")
    return expect
