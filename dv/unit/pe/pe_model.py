# =============================================================================
# pe_model.py : numerics model of one lane operation
# =============================================================================
"""Exact-arithmetic model of the dsk_pe lane.

FP32 mode rounds once: RN32(acc + a*b).
Dot2 modes round twice: s = RN24(p1 + p2) with unbounded exponent, then
RN32(acc + s).  Dot4 is the INT32 sum with two's-complement wrap.
"""

import math
from fractions import Fraction

import ml_dtypes
import numpy as np

FMT_FP32 = 0
FMT_BF16 = 1
FMT_FP16 = 2
FMT_E4M3 = 3
FMT_E5M2 = 4
FMT_INT8 = 5

FORMAT_BITS = {FMT_FP32: 32, FMT_BF16: 16, FMT_FP16: 16,
               FMT_E4M3: 8, FMT_E5M2: 8, FMT_INT8: 8}
FORMAT_PRODUCTS = {FMT_FP32: 1, FMT_BF16: 2, FMT_FP16: 2,
                   FMT_E4M3: 2, FMT_E5M2: 2, FMT_INT8: 4}
FORMAT_DTYPE = {FMT_FP32: (np.uint32, np.float32),
                FMT_BF16: (np.uint16, ml_dtypes.bfloat16),
                FMT_FP16: (np.uint16, np.float16),
                FMT_E4M3: (np.uint8, ml_dtypes.float8_e4m3fn),
                FMT_E5M2: (np.uint8, ml_dtypes.float8_e5m2)}

CANONICAL_NAN = 0x7FC00000
MASK32 = 0xFFFFFFFF


# -----------------------------------------------------------------------------
# Values: ('nan',), ('inf', sign) or ('num', sign, Fraction magnitude)
# -----------------------------------------------------------------------------
def decode(fmt, code):
    raw_type, float_type = FORMAT_DTYPE[fmt]
    value = float(np.array([code], dtype=raw_type).view(float_type)[0])
    if math.isnan(value):
        return ('nan',)
    sign = 1 if math.copysign(1.0, value) < 0 else 0
    if math.isinf(value):
        return ('inf', sign)
    return ('num', sign, Fraction(abs(value)))


def multiply(x, y):
    if x[0] == 'nan' or y[0] == 'nan':
        return ('nan',)
    sign = x[1] ^ y[1]
    if x[0] == 'inf' or y[0] == 'inf':
        other = y if x[0] == 'inf' else x
        if other[0] == 'num' and other[2] == 0:
            return ('nan',)
        return ('inf', sign)
    return ('num', sign, x[2] * y[2])


def floor_log2(m):
    num, den = m.numerator, m.denominator
    e = num.bit_length() - den.bit_length()
    if e >= 0:
        if num < (den << e):
            e -= 1
    elif (num << -e) < den:
        e -= 1
    return e


def round_precision(m, min_exp=None):
    """Round a positive magnitude to 24 bits, RNE, optional subnormal grid."""
    e = floor_log2(m)
    q = e - 23
    if min_exp is not None:
        q = max(q, min_exp - 23)
    num, den = m.numerator, m.denominator
    if q >= 0:
        den <<= q
    else:
        num <<= -q
    n, rest = divmod(num, den)
    if 2 * rest > den or (2 * rest == den and n % 2 == 1):
        n += 1
    return Fraction(n) * (Fraction(2) ** q)


def add(x, y, fp32):
    """IEEE addition with round to nearest even; fp32 selects the FP32 grid."""
    if x[0] == 'nan' or y[0] == 'nan':
        return ('nan',)
    if x[0] == 'inf' and y[0] == 'inf':
        return x if x[1] == y[1] else ('nan',)
    if x[0] == 'inf':
        return x
    if y[0] == 'inf':
        return y
    exact = (-x[2] if x[1] else x[2]) + (-y[2] if y[1] else y[2])
    if exact == 0:
        if x[2] == 0 and y[2] == 0:
            return ('num', x[1] & y[1], Fraction(0))
        return ('num', 0, Fraction(0))
    sign = 1 if exact < 0 else 0
    mag = round_precision(abs(exact), -126 if fp32 else None)
    if fp32 and mag >= Fraction(2) ** 128:
        return ('inf', sign)
    return ('num', sign, mag)


def encode_fp32(v):
    if v[0] == 'nan':
        return CANONICAL_NAN
    if v[0] == 'inf':
        return (v[1] << 31) | 0x7F800000
    sign, mag = v[1], v[2]
    if mag == 0:
        return sign << 31
    e = floor_log2(mag)
    if e < -126:
        frac = mag / (Fraction(2) ** -149)
        assert frac.denominator == 1
        return (sign << 31) | int(frac)
    sig = mag / (Fraction(2) ** (e - 23))
    assert sig.denominator == 1 and 2 ** 23 <= sig < 2 ** 24
    return (sign << 31) | ((e + 127) << 23) | (int(sig) - 2 ** 23)


# -----------------------------------------------------------------------------
# Lane operation
# -----------------------------------------------------------------------------
def field(word, index, bits):
    return (word >> (bits * index)) & ((1 << bits) - 1)


def signed8(code):
    return code - 256 if code & 0x80 else code


def products(fmt, a_word, b_word, valid):
    """Exact products of one lane, +0 for an invalid product."""
    bits = FORMAT_BITS[fmt]
    result = []
    for p in range(FORMAT_PRODUCTS[fmt]):
        if not (valid >> p) & 1:
            result.append(('num', 0, Fraction(0)))
            continue
        a = decode(fmt, field(a_word, p, bits))
        b = decode(fmt, field(b_word, p, bits))
        result.append(multiply(a, b))
    return result


def lane(fmt, a_word, b_word, valid, acc_word):
    """Result word of acc + sum of products for one lane, in the RTL's order."""
    if fmt == FMT_INT8:
        total = acc_word
        for p in range(4):
            if (valid >> p) & 1:
                total += signed8(field(a_word, p, 8)) * signed8(field(b_word, p, 8))
        return total & MASK32
    acc = decode(FMT_FP32, acc_word)
    prods = products(fmt, a_word, b_word, valid)
    if fmt == FMT_FP32:
        return encode_fp32(add(acc, prods[0], True))
    partial = add(prods[0], prods[1], False)
    return encode_fp32(add(acc, partial, True))


def exact_terms(fmt, a_word, b_word, valid, acc_word):
    """Terms of the element as values, for the error bound check."""
    return [decode(FMT_FP32, acc_word)] + products(fmt, a_word, b_word, valid)


def within_bound(fmt, a_word, b_word, valid, acc_word, result_word):
    """Compares a finite result with the specification's gamma_n bound.

    Returns 'ok' inside the bound, 'subnormal' for an exact value inside
    the FP32 subnormal range that misses the relative bound by no more than
    2^-150 per term, 'fail' otherwise, and None when a term or the result
    is not finite (checked by class only).
    """
    terms = exact_terms(fmt, a_word, b_word, valid, acc_word)
    if any(t[0] != 'num' for t in terms):
        return None
    res = decode(FMT_FP32, result_word)
    if res[0] != 'num':
        return None
    exact = sum((-t[2] if t[1] else t[2]) for t in terms)
    magnitude = sum(t[2] for t in terms)
    n = len(terms) + 1
    u = Fraction(1, 2 ** 24)
    gamma = n * u / (1 - n * u)
    value = -res[2] if res[1] else res[2]
    allowed = gamma * magnitude
    relaxed = allowed + len(terms) * Fraction(2) ** -150
    error = abs(value - exact)
    if abs(exact) < Fraction(2) ** -149:
        allowed = relaxed
    if error <= allowed:
        return 'ok'
    if abs(exact) < Fraction(2) ** -126 and error <= relaxed:
        return 'subnormal'
    return 'fail'


def expected_class(fmt, a_word, b_word, valid, acc_word):
    """IEEE class of the exact element: 'nan', 'inf+', 'inf-' or 'num'."""
    terms = exact_terms(fmt, a_word, b_word, valid, acc_word)
    if any(t[0] == 'nan' for t in terms):
        return 'nan'
    infs = {t[1] for t in terms if t[0] == 'inf'}
    if len(infs) == 2:
        return 'nan'
    if infs:
        return 'inf-' if 1 in infs else 'inf+'
    return 'num'
