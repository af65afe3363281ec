#!/usr/bin/env python3
# =============================================================================
# gen_cluster.py : cluster test jobs and expected accumulator rows
# =============================================================================
"""Writes the jobs of the cluster test, one record per line.

C fmt k c_lines b_lines prod_log2 mode     start of a job (mode 0 random,
                                           1 ideal timing, 2 reset mid-job,
                                           3 stop and flush mid-job,
                                           4 directed cluster states,
                                           5 same-line distance sweep)
R wpar key line data                       one B line in the row cache
O cluster kind wpar window slot valid value key0..key3 okey last first
L cluster data                             expected line of the DRAIN above
Q cluster wpar key line last_use           expected row-cache request
P lane_cycles wend0 wend1 span0 span1 busy0 busy1
                                           expected totals of the job, the
                                           read span of an ideal job and the
                                           issue cycles of each cluster
E                                          end of the job
"""

import argparse
import random

import pe_model as m

OP_MAC, OP_WEND, OP_DRAIN, OP_MARK = 0, 1, 2, 3
N_CLUSTERS = 2
# minimum read distance of two beats on one accumulator line, in cycles
SAME_LINE_DIST = 5
ACC_LINES = 512
LANES = 16
BYTES = {m.FMT_FP32: 4, m.FMT_BF16: 2, m.FMT_FP16: 2, m.FMT_E4M3: 1, m.FMT_E5M2: 1,
         m.FMT_INT8: 1}
PROD_LOG2 = {m.FMT_FP32: 0, m.FMT_BF16: 1, m.FMT_FP16: 1, m.FMT_E4M3: 1, m.FMT_E5M2: 1,
             m.FMT_INT8: 2}
INF_CODE = {m.FMT_FP32: 0x7F800000, m.FMT_BF16: 0x7F80, m.FMT_FP16: 0x7C00,
            m.FMT_E4M3: 0x7F, m.FMT_E5M2: 0x7C, m.FMT_INT8: 0x80}


def rand_element(rng, fmt):
    """Mostly moderate finite values, occasionally anything."""
    bits = m.FORMAT_BITS[fmt]
    if fmt == m.FMT_INT8 or rng.random() < 0.05:
        return rng.getrandbits(bits)
    if fmt == m.FMT_FP32:
        return (rng.getrandbits(1) << 31) | ((127 + rng.randint(-10, 10)) << 23) | rng.getrandbits(23)
    if fmt == m.FMT_BF16:
        return (rng.getrandbits(1) << 15) | ((127 + rng.randint(-10, 10)) << 7) | rng.getrandbits(7)
    if fmt == m.FMT_FP16:
        return (rng.getrandbits(1) << 15) | ((15 + rng.randint(-6, 6)) << 10) | rng.getrandbits(10)
    if fmt == m.FMT_E4M3:
        return (rng.getrandbits(1) << 7) | (rng.randint(3, 11) << 3) | rng.getrandbits(3)
    return (rng.getrandbits(1) << 7) | (rng.randint(10, 20) << 2) | rng.getrandbits(2)


def read_span(lengths, slots, c_lines):
    """Cycles from the first to the last accumulator read of an operation
    stream without delays: one beat per cycle, and a beat reads its line no
    earlier than SAME_LINE_DIST cycles after the previous read of it."""
    last_read = {}
    cycle = -1
    first = None
    for length, slot in zip(lengths, slots):
        for beat in range(length):
            cycle += 1
            if beat < c_lines:
                line = slot + beat
                if line in last_read:
                    cycle = max(cycle, last_read[line] + SAME_LINE_DIST)
                last_read[line] = cycle
                if first is None:
                    first = cycle
                last = cycle
    return last - first + 1


def make_job(rng, fmt, k, out, mode=0, ideal_ops=48, distance=0):
    bits = m.FORMAT_BITS[fmt]
    per_line = 512 // bits
    c_lines = (k + 15) // 16
    b_lines = (k * BYTES[fmt] + 63) // 64
    n_prod = 1 << PROD_LOG2[fmt]
    out.append(f'C {fmt} {k} {c_lines} {b_lines} {PROD_LOG2[fmt]} {mode}')
    ideal = mode == 1

    # B rows: key 0 of each parity holds infinities, padding beyond k is 0xFF
    # Keys from n_keys on are read only by operations on a slot that was
    # drained before, which may leave the parking queue after the operations
    # behind them. Each such product takes the next of these keys, so the
    # test can tell their row requests apart.
    n_keys = 12
    n_reused_keys = 128
    reused_serial = [0]
    rows = {}
    for wpar in range(2):
        for key in range(n_keys + n_reused_keys):
            elements = []
            for f in range(b_lines * per_line):
                if f >= k:
                    elements.append((1 << bits) - 1)
                elif key == 0:
                    elements.append(INF_CODE[fmt] | (rng.getrandbits(1) << (bits - 1)))
                else:
                    elements.append(rand_element(rng, fmt))
            rows[(wpar, key)] = elements
            for line in range(b_lines):
                word = 0
                for e in range(per_line):
                    word |= elements[line * per_line + e] << (bits * e)
                out.append(f'R {wpar} {key:x} {line:x} {word:0128x}')

    max_rows = ACC_LINES // c_lines
    n_windows = 1 if mode in (1, 4, 5) else 3
    per_window = max(1, min(6, max_rows // (n_windows * N_CLUSTERS) - 1))
    macs_per_window = 10 if k > 256 else 24
    if ideal:
        # enough rows that no line repeats inside the adder pipeline
        per_window = 8
        macs_per_window = ideal_ops
    if mode == 4:
        per_window = 8
        macs_per_window = 8
    if mode == 5:
        # distance rows in turn, one valid product each, one beat each
        per_window = distance
        macs_per_window = 60
    spans = []
    busy = []
    lane_cycles = 0
    wends = []
    okey_serial = [1]
    for cluster in range(N_CLUSTERS):
        acc = [[0] * LANES for _ in range(ACC_LINES)]
        next_slot = cluster * (max_rows // N_CLUSTERS) * c_lines
        ops = []
        requests = []
        window_rows = []
        row_okey = {}
        row_first = {}
        wend_count = 0
        lengths = []
        slots = []

        def open_row(slot, window):
            row_okey[slot] = okey_serial[0]
            row_first[slot] = window
            okey_serial[0] += 1

        drained = set()

        def drain_row(slot, window):
            drained.add(slot)
            ops.append(f'O {cluster} {OP_DRAIN} {window & 1} {window:x} {slot:x} 0 0 0 0 0 0 '
                       f'{row_okey[slot]:x} 0 {row_first[slot]:x}')
            for line in range(c_lines):
                word = 0
                for lane in range(LANES):
                    word |= acc[slot + line][lane] << (32 * lane)
                    acc[slot + line][lane] = 0
                ops.append(f'L {cluster} {word:0128x}')

        def drain_rows(rows_of_window, window, last):
            for slot in rows_of_window:
                drain_row(slot, window)
            ops.append(f'O {cluster} {OP_MARK} {window & 1} {window:x} 0 0 0 0 0 0 0 0 '
                       f'{int(last)} {window:x}')

        active = cluster == 0 or mode != 4
        for window in range(n_windows):
            wpar = window & 1
            if window > 0:
                drain_rows(window_rows, window - 1, False)
            window_rows = []
            for _ in range(per_window):
                window_rows.append(next_slot)
                open_row(next_slot, window)
                next_slot += c_lines
            history = []
            reuse = None
            n_macs = 0
            if active:
                n_macs = macs_per_window + (1 if mode == 4 else 0)
            for index in range(n_macs):
                # A victim drains in the middle of the window and its slot
                # opens a new row at once, so the MAC right after the DRAIN
                # adds into the slot it has just drained.
                if (mode == 0 and index > 0 and rng.random() < 0.06) or (mode == 4 and index == 8):
                    reuse = rng.choice(window_rows) if mode == 0 else window_rows[0]
                    drain_row(reuse, window)
                    open_row(reuse, window)
                # repeat a recent row at distance 1 to 8 about half the time
                if reuse is not None:
                    slot = reuse
                    reuse = None
                elif mode == 4:
                    slot = window_rows[index]
                elif ideal or mode == 5:
                    slot = window_rows[index % per_window]
                elif history and rng.random() < 0.5:
                    slot = history[-min(len(history), rng.randint(1, 8))]
                else:
                    slot = rng.choice(window_rows)
                history.append(slot)
                valid = rng.getrandbits(n_prod)
                if rng.random() < 0.05:
                    valid = 0
                if ideal:
                    valid = (1 << n_prod) - 1
                if mode in (4, 5):
                    valid = 1
                n_valid = bin(valid).count('1')
                length = max(c_lines, n_valid * b_lines)
                lengths.append(length)
                slots.append(slot)
                keys = [rng.randrange(n_keys) for _ in range(4)]
                for p in range(4):
                    # invalid products point at the row of infinities
                    if not (valid >> p) & 1 and rng.random() < 0.7:
                        keys[p] = 0
                    if (valid >> p) & 1 and keys[p] == 0 and rng.random() < 0.8:
                        keys[p] = 1 + rng.randrange(n_keys - 1)
                    if (valid >> p) & 1 and slot in drained:
                        keys[p] = n_keys + reused_serial[0] % n_reused_keys
                        reused_serial[0] += 1
                value = 0
                for p in range(n_prod):
                    value |= rand_element(rng, fmt) << (bits * p)
                if n_prod * bits < 32:
                    value |= rng.getrandbits(32 - n_prod * bits) << (n_prod * bits)
                ops.append(f'O {cluster} {OP_MAC} {wpar} {window:x} {slot:x} {valid:x} {value:08x} '
                           f'{keys[0]:x} {keys[1]:x} {keys[2]:x} {keys[3]:x} 0 0 {row_first[slot]:x}')
                for g in range(b_lines):
                    for p in range(n_prod):
                        if (valid >> p) & 1:
                            requests.append(f'Q {cluster} {wpar} {keys[p]:x} {g:x} {int(g == b_lines - 1)}')
                for j in range(c_lines):
                    for lane in range(LANES):
                        f = 16 * j + lane
                        lane_valid = valid if f < k else 0
                        b_word = 0
                        for p in range(n_prod):
                            if (lane_valid >> p) & 1:
                                b_word |= rows[(wpar, keys[p])][f] << (bits * p)
                        acc[slot + j][lane] = m.lane(fmt, value, b_word, lane_valid,
                                                     acc[slot + j][lane])
                    if valid:
                        lane_cycles += min(LANES, max(0, k - 16 * j))
            ops.append(f'O {cluster} {OP_WEND} {wpar} {window:x} 0 0 0 0 0 0 0 0 0 {window:x}')
            wend_count += 1
        if mode == 4:
            drain_rows(sorted(set(window_rows)), n_windows - 1, True)
        else:
            drain_rows(window_rows, n_windows - 1, True)
        wends.append(wend_count)
        spans.append(read_span(lengths, slots, c_lines) if (ideal or mode == 5) and lengths else 0)
        busy.append(sum(lengths))
        out.extend(ops)
        out.extend(requests)
    out.append(f'P {lane_cycles:x} {wends[0]:x} {wends[1]:x} {spans[0]:x} {spans[1]:x} '
               f'{busy[0]:x} {busy[1]:x}')
    out.append('E')


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--seed', type=int, default=7)
    parser.add_argument('--ideal-ops', type=int, default=0,
                        help='write only ideal-timing jobs of this many operations')
    args = parser.parse_args()
    rng = random.Random(args.seed)
    out = []
    formats = (m.FMT_FP32, m.FMT_BF16, m.FMT_FP16, m.FMT_E4M3, m.FMT_E5M2, m.FMT_INT8)
    if args.ideal_ops:
        for fmt in formats:
            for k in (16, 64):
                make_job(rng, fmt, k, out, mode=1, ideal_ops=args.ideal_ops)
        with open(args.out, 'w') as f:
            f.write('\n'.join(out) + '\n')
        return
    sizes = [1, 15, 16, 17, 20, 512, 33, 100, 257]
    for fmt in formats:
        for k in sizes:
            make_job(rng, fmt, k, out)
    for fmt in formats:
        for k in (16, 64):
            make_job(rng, fmt, k, out, mode=1)
    # a reset in the middle of a job, then a job whose first operation is
    # offered in the first cycle after the reset
    make_job(rng, m.FMT_BF16, 20, out, mode=2)
    make_job(rng, m.FMT_FP32, 17, out)
    make_job(rng, m.FMT_INT8, 100, out, mode=2)
    make_job(rng, m.FMT_E4M3, 33, out)
    # stop and flush in the middle of a job, then a normal job
    make_job(rng, m.FMT_FP16, 48, out, mode=3)
    make_job(rng, m.FMT_E5M2, 70, out)
    make_job(rng, m.FMT_FP32, 512, out, mode=3)
    make_job(rng, m.FMT_INT8, 16, out)
    # cluster states in directed situations
    make_job(rng, m.FMT_FP32, 16, out, mode=4)
    # back-to-back operations on one line at every distance up to L_ADD
    for fmt in formats:
        for distance in range(1, 8):
            make_job(rng, fmt, 16, out, mode=5, distance=distance)
    with open(args.out, 'w') as f:
        f.write('\n'.join(out) + '\n')


if __name__ == '__main__':
    main()
