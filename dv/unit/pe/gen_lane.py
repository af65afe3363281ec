#!/usr/bin/env python3
# =============================================================================
# gen_lane.py : lane test vectors and expected results
# =============================================================================
"""Writes one vector per line: group fmt a b valid acc expected (hex)."""

import argparse
import random
import struct

import numpy as np

import pe_model as m

ACC_SET = [0x00000000, 0x80000000, 0x3F800000, 0xBF800000, 0x00000001,
           0x80400000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000, 0xFF800000,
           0x7FC00000, 0x40490FDB, 0x8DA24260, 0x7149F2CA, 0x00800000,
           0x3A000001]

PAD_GROUP = 15
PAD_BEATS = 16


def f32(x):
    return struct.unpack('<I', struct.pack('<f', x))[0]


def rand_small(rng, fmt, spread):
    """Random code of a 16-bit or 8-bit format with a narrow exponent range."""
    if fmt == m.FMT_BF16:
        exp = 127 + rng.randint(-spread, spread)
        return (rng.getrandbits(1) << 15) | (exp << 7) | rng.getrandbits(7)
    exp = 15 + rng.randint(-min(spread, 14), min(spread, 15))
    return (rng.getrandbits(1) << 15) | (exp << 10) | rng.getrandbits(10)


def rand_fp32(rng, spread):
    exp = 127 + rng.randint(-spread, spread)
    return (rng.getrandbits(1) << 31) | (exp << 23) | rng.getrandbits(23)


def special16(rng, fmt):
    if fmt == m.FMT_BF16:
        table = [0x0000, 0x8000, 0x7F80, 0xFF80, 0x7FC0, 0x7F81, 0x0001, 0x807F,
                 0x7F7F, 0xFF7F, 0x0080, 0x3F80]
    else:
        table = [0x0000, 0x8000, 0x7C00, 0xFC00, 0x7E00, 0x7C01, 0x0001, 0x83FF,
                 0x7BFF, 0xFBFF, 0x0400, 0x3C00]
    return rng.choice(table)


def special32(rng):
    table = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000,
             0x7F800001, 0x00000001, 0x807FFFFF, 0x7F7FFFFF, 0xFF7FFFFF,
             0x00800000, 0x3F800000, 0x00400000]
    return rng.choice(table)


def vectors_fp8():
    for fmt in (m.FMT_E4M3, m.FMT_E5M2):
        for i in range(256):
            for j in range(256):
                a = i | (((i * 7 + 3) & 0xFF) << 8)
                b = j | (((j * 13 + 5) & 0xFF) << 8)
                valid = 1 if (i + j) % 5 == 0 else 3
                acc = ACC_SET[(i * 256 + j) % len(ACC_SET)]
                yield 0, fmt, a, b, valid, acc


def vectors_dot2(rng, fmt, group, count):
    for n in range(count):
        kind = n % 8
        if kind == 0:
            a = rng.getrandbits(32)
            b = rng.getrandbits(32)
            acc = rng.getrandbits(32)
        elif kind == 1:
            # cancellation of the two products
            x = rand_small(rng, fmt, 20)
            y = rand_small(rng, fmt, 20)
            a = x | ((x ^ 0x8000) << 16)
            b = y | (y << 16)
            acc = rng.choice([0, 0x80000000, rand_fp32(rng, 10)])
        elif kind == 2:
            # subnormal operands
            a = rng.getrandbits(16) & 0x807F if fmt == m.FMT_BF16 else rng.getrandbits(16) & 0x83FF
            a |= (rng.getrandbits(16) & 0x807F if fmt == m.FMT_BF16 else rng.getrandbits(16) & 0x83FF) << 16
            b = rand_small(rng, fmt, 4) | (rand_small(rng, fmt, 4) << 16)
            acc = rng.choice([0, 0x80000000, rng.getrandbits(23), 0x80000000 | rng.getrandbits(23)])
        elif kind == 3:
            a = special16(rng, fmt) | (rand_small(rng, fmt, 30) << 16)
            b = rand_small(rng, fmt, 30) | (special16(rng, fmt) << 16)
            acc = rng.choice(ACC_SET)
        elif kind == 4:
            # products that sum against the accumulator
            a = rand_small(rng, fmt, 6) | (rand_small(rng, fmt, 6) << 16)
            b = rand_small(rng, fmt, 6) | (rand_small(rng, fmt, 6) << 16)
            acc = rand_fp32(rng, 12)
        elif kind == 5:
            # products far apart in exponent, rounding in the pre-add
            a = rand_small(rng, fmt, 40) | (rand_small(rng, fmt, 40) << 16)
            b = rand_small(rng, fmt, 40) | (rand_small(rng, fmt, 40) << 16)
            acc = rng.choice([0, 0x80000000, rand_fp32(rng, 60)])
        elif kind == 6:
            # large magnitudes toward overflow
            big = 0x7F00 if fmt == m.FMT_BF16 else 0x7800
            a = (big | rng.getrandbits(7)) | ((big | rng.getrandbits(7)) << 16)
            b = (big | rng.getrandbits(7)) | (((big | rng.getrandbits(7)) ^ rng.choice([0, 0x8000])) << 16)
            acc = rng.choice([0x7F7FFFFF, 0xFF7FFFFF, 0, rand_fp32(rng, 120)])
        else:
            a = rand_small(rng, fmt, 10) | (rand_small(rng, fmt, 10) << 16)
            b = rand_small(rng, fmt, 10) | (rand_small(rng, fmt, 10) << 16)
            acc = rand_fp32(rng, 20)
        valid = rng.choice([3, 3, 3, 1, 2, 0])
        yield group, fmt, a, b, valid, acc


def vectors_fp32(rng, count):
    for n in range(count):
        kind = n % 8
        if kind == 0:
            a, b, acc = rng.getrandbits(32), rng.getrandbits(32), rng.getrandbits(32)
        elif kind == 1:
            # round to nearest even ties: acc + odd multiple of half an ulp
            acc = rand_fp32(rng, 30) & ~0x7
            exp = (acc >> 23) & 0xFF
            a = ((exp - 24) << 23) | (rng.getrandbits(3) << 20)
            b = 0x3F800000 | (rng.getrandbits(1) << 31)
        elif kind == 2:
            # subnormal operands and results
            a = rng.getrandbits(23) | (rng.getrandbits(1) << 31)
            b = rand_fp32(rng, 20)
            acc = rng.choice([0, 0x80000000, rng.getrandbits(23), 0x80000000 | rng.getrandbits(23)])
        elif kind == 3:
            a, b, acc = special32(rng), rand_fp32(rng, 60), rng.choice(ACC_SET)
            if rng.getrandbits(1):
                a, b = b, a
        elif kind == 4:
            # cancellation against the accumulator
            a = rand_fp32(rng, 20)
            b = rand_fp32(rng, 20)
            prod = m.decode(m.FMT_FP32, a)[2] * m.decode(m.FMT_FP32, b)[2]
            near = m.encode_fp32(('num', 0, m.round_precision(prod, -126)))
            sign = ((a ^ b) >> 31) ^ 1
            acc = ((near + rng.randint(-3, 3)) & 0x7FFFFFFF) | (sign << 31)
        elif kind == 5:
            # products near the bottom of the range
            a = rand_fp32(rng, 10) - (rng.randint(60, 75) << 23)
            b = rand_fp32(rng, 10) - (rng.randint(60, 75) << 23)
            a &= 0xFFFFFFFF
            b &= 0xFFFFFFFF
            acc = rng.choice([0, 0x80000000, rng.getrandbits(24), rand_fp32(rng, 120)])
        elif kind == 6:
            # overflow
            a = 0x7F000000 | rng.getrandbits(23) | (rng.getrandbits(1) << 31)
            b = 0x40000000 | rng.getrandbits(23)
            acc = rng.choice([0x7F7FFFFF, 0xFF7FFFFF, 0, rand_fp32(rng, 127)])
        else:
            a, b, acc = rand_fp32(rng, 40), rand_fp32(rng, 40), rand_fp32(rng, 60)
        valid = 0 if n % 23 == 0 else 1
        yield 3, m.FMT_FP32, a, b, valid, acc


def half_code(fmt, value):
    """Code of a value exactly representable in a 16-bit format."""
    raw_type, float_type = m.FORMAT_DTYPE[fmt]
    return int(np.array([value], dtype=float_type).view(raw_type)[0])


def vectors_ties(only):
    """Exact ties in the final rounding and in the dot2 pre-add."""
    one = 0x3F800000
    for fmt, group in ((m.FMT_BF16, 1), (m.FMT_FP16, 2)):
        if fmt != only:
            continue
        tiny = half_code(fmt, 2.0 ** -12)
        for acc in (one, one + 1, one + 2, one + 3, 0xBF800001):
            yield group, fmt, tiny, tiny, 1, acc
            yield group, fmt, tiny << 16, (tiny ^ 0x8000) << 16, 2, acc
        big = half_code(fmt, 2.0 ** 12)
        for small in (1.0, 3.0, -1.0, -3.0, 5.0):
            s_code = half_code(fmt, small)
            for acc in (0, 0xCB800000, 0x4B800000):
                yield group, fmt, big | (s_code << 16), big | (half_code(fmt, 1.0) << 16), 3, acc
        if fmt == m.FMT_FP16:
            wide = half_code(fmt, 2.0 ** 12 * (1 + 2.0 ** -10))
            for small in (1.0, 3.0, 5.0):
                s_code = half_code(fmt, small)
                for acc in (0, 0xCB800000):
                    yield group, fmt, wide | (s_code << 16), big | (half_code(fmt, 1.0) << 16), 3, acc
    for acc in (one, one + 1, 0x4B000000, 0x4B000001, 0x00000001, 0x00000003):
        if only != m.FMT_FP32:
            break
        exp = max((acc >> 23) & 0xFF, 1)
        half_ulp = ((exp - 24) << 23) if exp > 24 else 0x00000001
        yield 3, m.FMT_FP32, half_ulp, 0x3F800000, 1, acc
        yield 3, m.FMT_FP32, half_ulp | 0x00400000, 0x3F800000, 1, acc
        yield 3, m.FMT_FP32, half_ulp, 0x3F000000, 1, acc


def vectors_int8(rng, count):
    extremes = [0x00, 0x01, 0x7F, 0x80, 0x81, 0xFF]
    for n in range(count):
        if n % 4 == 0:
            a = sum(rng.choice(extremes) << (8 * p) for p in range(4))
            b = sum(rng.choice(extremes) << (8 * p) for p in range(4))
            acc = rng.choice([0, 0x7FFFFFFF, 0x80000000, 0xFFFFFFFF, 0x7FFF0000])
        else:
            a, b, acc = rng.getrandbits(32), rng.getrandbits(32), rng.getrandbits(32)
        valid = rng.choice([0xF, 0xF, 0xF, rng.getrandbits(4)])
        yield 4, m.FMT_INT8, a, b, valid, acc
    # every product at its most negative, wrapping past the top
    yield 4, m.FMT_INT8, 0x80808080, 0x80808080, 0xF, 0x7FFFFFFF
    yield 4, m.FMT_INT8, 0x80808080, 0x7F7F7F7F, 0xF, 0x80000000


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--count', type=int, default=12000)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    sources = [vectors_fp8(),
               vectors_dot2(rng, m.FMT_BF16, 1, args.count),
               vectors_dot2(rng, m.FMT_FP16, 2, args.count),
               vectors_fp32(rng, args.count),
               vectors_ties(m.FMT_BF16),
               vectors_ties(m.FMT_FP16),
               vectors_ties(m.FMT_FP32),
               vectors_int8(rng, args.count)]
    with open(args.out, 'w') as out:
        for source in sources:
            fmt = 0
            for group, fmt, a, b, valid, acc in source:
                expected = m.lane(fmt, a, b, valid, acc)
                out.write(f'{group:x} {fmt:x} {a:08x} {b:08x} {valid:x} {acc:08x} {expected:08x}\n')
            # idle beats in the old format let the pipeline empty
            for _ in range(PAD_BEATS):
                out.write(f'{PAD_GROUP:x} {fmt:x} 00000000 00000000 0 00000000 00000000\n')


if __name__ == '__main__':
    main()
