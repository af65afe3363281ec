# =============================================================================
# formats.py : input formats and raw-bit conversion
# =============================================================================

from dataclasses import dataclass

import ml_dtypes
import numpy as np

FMT_FP32 = 0
FMT_BF16 = 1
FMT_FP16 = 2
FMT_E4M3 = 3
FMT_E5M2 = 4
FMT_INT8 = 5


@dataclass(frozen=True)
class Format:
    code: int
    name: str
    nbytes: int
    dtype: object
    bits_dtype: object
    prod_log2: int

    @property
    def is_int(self):
        return self.code == FMT_INT8


FORMATS = {
    FMT_FP32: Format(FMT_FP32, "fp32", 4, np.float32, np.uint32, 0),
    FMT_BF16: Format(FMT_BF16, "bf16", 2, ml_dtypes.bfloat16, np.uint16, 1),
    FMT_FP16: Format(FMT_FP16, "fp16", 2, np.float16, np.uint16, 1),
    FMT_E4M3: Format(FMT_E4M3, "e4m3", 1, ml_dtypes.float8_e4m3fn, np.uint8, 1),
    FMT_E5M2: Format(FMT_E5M2, "e5m2", 1, ml_dtypes.float8_e5m2, np.uint8, 1),
    FMT_INT8: Format(FMT_INT8, "int8", 1, np.int8, np.uint8, 2),
}

BY_NAME = {fmt.name: fmt for fmt in FORMATS.values()}

FP32_MIN_SUBNORMAL = 2.0 ** -149
FP32_MIN_NORMAL = 2.0 ** -126
FP32_MAX = float(np.finfo(np.float32).max)
UNIT_ROUNDOFF = 2.0 ** -24


def fmt_of(code_or_name):
    if isinstance(code_or_name, Format):
        return code_or_name
    if isinstance(code_or_name, str):
        return BY_NAME[code_or_name]
    return FORMATS[int(code_or_name)]


# -----------------------------------------------------------------------------
# Values to raw bits and back
# -----------------------------------------------------------------------------
def encode(values, fmt):
    """Round values to the format (nearest even) and return raw bits."""
    fmt = fmt_of(fmt)
    values = np.asarray(values)
    if fmt.is_int:
        return np.asarray(values, dtype=np.int64).astype(np.int8).view(np.uint8)
    return np.asarray(values, dtype=np.float64).astype(fmt.dtype).view(fmt.bits_dtype)


def decode(bits, fmt):
    """Raw bits to float64, or to int64 for INT8."""
    fmt = fmt_of(fmt)
    bits = np.asarray(bits).astype(fmt.bits_dtype)
    if fmt.is_int:
        return bits.view(np.int8).astype(np.int64)
    with np.errstate(invalid="ignore"):
        return bits.view(fmt.dtype).astype(np.float64)


def quantize(values, fmt):
    """Nearest representable values, as float64 or int64."""
    return decode(encode(values, fmt), fmt)


def to_bytes(bits, fmt):
    fmt = fmt_of(fmt)
    little = np.dtype(fmt.bits_dtype).newbyteorder("<")
    return np.asarray(bits).astype(little).tobytes()


def from_bytes(data, fmt):
    fmt = fmt_of(fmt)
    little = np.dtype(fmt.bits_dtype).newbyteorder("<")
    return np.frombuffer(bytes(data), dtype=little).astype(fmt.bits_dtype)


# -----------------------------------------------------------------------------
# Accumulator words (FP32 or INT32)
# -----------------------------------------------------------------------------
def acc_encode(values, fmt):
    fmt = fmt_of(fmt)
    if fmt.is_int:
        wrapped = np.asarray(values, dtype=np.int64) & 0xFFFFFFFF
        return wrapped.astype(np.uint32)
    return np.asarray(values, dtype=np.float64).astype(np.float32).view(np.uint32)


def acc_decode(words, fmt):
    fmt = fmt_of(fmt)
    words = np.asarray(words).astype(np.uint32)
    if fmt.is_int:
        return words.view(np.int32).astype(np.int64)
    return words.view(np.float32).astype(np.float64)


def wrap_int32(values):
    values = np.asarray(values, dtype=np.int64) & 0xFFFFFFFF
    return np.where(values >= 2 ** 31, values - 2 ** 32, values)


# -----------------------------------------------------------------------------
# Random values, exactly representable in the format
# -----------------------------------------------------------------------------
VALUE_SPREAD = {
    FMT_FP32: 6,
    FMT_BF16: 6,
    FMT_FP16: 3,
    FMT_E4M3: 2,
    FMT_E5M2: 3,
}


def random_values(rng, count, fmt):
    fmt = fmt_of(fmt)
    if fmt.is_int:
        return rng.integers(-128, 128, size=count).astype(np.int64)
    spread = VALUE_SPREAD[fmt.code]
    mantissa = rng.uniform(0.5, 2.0, size=count)
    sign = np.where(rng.random(count) < 0.5, -1.0, 1.0)
    scale = np.exp2(rng.integers(-spread, spread + 1, size=count))
    values = quantize(sign * mantissa * scale, fmt)
    # Keep every value finite and nonzero after rounding
    values[~np.isfinite(values)] = 1.0
    values[values == 0] = 0.5
    return values


def random_acc(rng, count, fmt):
    """C_in words as values: FP32, or INT32 over the whole range."""
    fmt = fmt_of(fmt)
    if fmt.is_int:
        return rng.integers(-2 ** 31, 2 ** 31, size=count).astype(np.int64)
    values = rng.uniform(-8.0, 8.0, size=count)
    return values.astype(np.float32).astype(np.float64)
