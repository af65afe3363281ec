# =============================================================================
# job.py : contraction job, placement, descriptor and expected C
# =============================================================================

import struct

import numpy as np

from . import formats as fm
from .memory import LINE_BYTES

MAX_ORDER = 6
DESC_BYTES = 128
ADDR_LIMIT = 1 << 64
KEY_LIMIT = 1 << 48

# Descriptor checks, in the order the block applies them
DESC_OK = 0
FIELD_ORDER = 1
FIELD_CMASK = 2
FIELD_EXTENT = 3
FIELD_KEYWIDTH = 4
FIELD_K = 5
FIELD_FORMAT = 6
FIELD_ALIGN = 7
FIELD_STRIDE = 8
FIELD_ADDR = 9
FIELD_OVERLAP = 10

FIELD_NAMES = {
    FIELD_ORDER: "order",
    FIELD_CMASK: "cmask",
    FIELD_EXTENT: "extent",
    FIELD_KEYWIDTH: "keywidth",
    FIELD_K: "k",
    FIELD_FORMAT: "format",
    FIELD_ALIGN: "align",
    FIELD_STRIDE: "stride",
    FIELD_ADDR: "addr",
    FIELD_OVERLAP: "overlap",
}

# Error causes and status word
CAUSE_DESC = 1
CAUSE_INDEX = 2
CAUSE_RDERR = 3
CAUSE_WRERR = 4
CAUSE_ABORT = 5

STATUS_MARKER = 0x5A5A5A5A


def status_done():
    return 0x1


def status_error(cause, detail):
    return 0x2 | (cause << 4) | ((detail & 0xFF) << 8)


def round_up(value, unit):
    return -(-value // unit) * unit


# -----------------------------------------------------------------------------
# Keys
# -----------------------------------------------------------------------------
def mode_sets(order, cmask):
    cmodes = [m for m in range(order) if cmask >> m & 1]
    fmodes = [m for m in range(order) if not cmask >> m & 1]
    return cmodes, fmodes


def mixed_radix(idx, extents, modes):
    """Lowest listed mode most significant, extents as radices."""
    key = np.zeros(idx.shape[0], dtype=np.uint64)
    for m in modes:
        key = key * np.uint64(extents[m]) + idx[:, m].astype(np.uint64)
    return key


def extent_product(extents, modes):
    product = 1
    for m in modes:
        product *= int(extents[m])
    return product


# -----------------------------------------------------------------------------
# Job
# -----------------------------------------------------------------------------
class Job:
    """One descriptor with its arrays, B rows, C_in rows and placement."""

    def __init__(self, order, cmask, extents, k, fmt, idx, values):
        self.order = order
        self.cmask = cmask
        self.extents = [int(e) for e in extents]
        self.k = k
        self.fmt = fm.fmt_of(fmt)
        self.idx = np.asarray(idx, dtype=np.uint64).reshape(-1, order)
        self.values = np.asarray(values)
        self.val_bits = fm.encode(self.values, self.fmt)
        self.b_keys = np.zeros(0, dtype=np.uint64)
        self.b_values = None
        self.c_rows = np.zeros(0, dtype=np.uint64)
        self.c_values = None
        self.idx_base = [0] * MAX_ORDER
        self.val_base = 0
        self.b_base = 0
        self.b_stride = 0
        self.c_base = 0
        self.c_stride = 0
        self.desc_addr = 0
        self.overrides = {}
        self.garbage = False
        self.status_init = STATUS_MARKER
        # Acceptable STATUS words after the run, and how C is checked:
        # "exact", "loose" (reached rows free) or "untouched"
        self.status_values = [status_done()]
        self.c_check = "exact"
        self.bad_nnz = None
        # WIN_CTRL.C_LEVEL in force when the job starts
        self.c_level = 4

    @property
    def nnz(self):
        return self.idx.shape[0]

    @property
    def cmodes(self):
        return mode_sets(self.order, self.cmask)[0]

    @property
    def fmodes(self):
        return mode_sets(self.order, self.cmask)[1]

    @property
    def p_c(self):
        return extent_product(self.extents, self.cmodes)

    @property
    def p_f(self):
        return extent_product(self.extents, self.fmodes)

    def ckeys(self):
        return mixed_radix(self.idx, self.extents, self.cmodes)

    def okeys(self):
        return mixed_radix(self.idx, self.extents, self.fmodes)

    def loose_okeys(self):
        """Output keys that a failed job may have merged."""
        stop = self.nnz if self.bad_nnz is None else self.bad_nnz
        return mixed_radix(self.idx[:stop], self.extents, self.fmodes)

    def fail(self, cause, detail, c_check="loose"):
        self.status_values = [status_error(cause, detail)]
        self.c_check = c_check

    @property
    def b_row_bytes(self):
        return self.k * self.fmt.nbytes

    @property
    def c_row_bytes(self):
        return 4 * self.k

    def b_addr(self, key):
        return self.b_base + int(key) * self.b_stride

    def c_addr(self, row):
        return self.c_base + int(row) * self.c_stride

    def b_end(self):
        return self.b_base + (self.p_c - 1) * self.b_stride + self.b_row_bytes

    def c_end(self):
        return self.c_base + (self.p_f - 1) * self.c_stride + self.c_row_bytes

    # -------------------------------------------------------------------------
    # Operands
    # -------------------------------------------------------------------------
    def set_b(self, keys, values):
        keys = np.asarray(keys, dtype=np.uint64)
        order = np.argsort(keys, kind="stable")
        self.b_keys = keys[order]
        self.b_values = np.asarray(values)[order]
        self.b_bits = fm.encode(self.b_values, self.fmt)

    def set_c(self, rows, values):
        rows = np.asarray(rows, dtype=np.uint64)
        order = np.argsort(rows, kind="stable")
        self.c_rows = rows[order]
        self.c_values = np.asarray(values)[order]
        self.c_bits = fm.acc_encode(self.c_values, self.fmt)
        self.c_values = fm.acc_decode(self.c_bits, self.fmt)

    # -------------------------------------------------------------------------
    # Descriptor
    # -------------------------------------------------------------------------
    def fields(self):
        desc = {
            "order": self.order,
            "format": self.fmt.code,
            "cmask": self.cmask,
            "k": self.k,
            "nnz": self.nnz,
            "extent": list(self.extents) + [0] * (MAX_ORDER - self.order),
            "val_base": self.val_base,
            "b_base": self.b_base,
            "b_stride": self.b_stride,
            "c_base": self.c_base,
            "c_stride": self.c_stride,
            "idx_base": list(self.idx_base),
        }
        for name, value in self.overrides.items():
            desc[name] = value
        return desc

    def descriptor(self, rng=None):
        desc = self.fields()
        raw = bytearray(DESC_BYTES)
        if self.garbage and rng is not None:
            raw[:] = rng.integers(0, 256, size=DESC_BYTES, dtype=np.uint8).tobytes()
        extent = list(desc["extent"])
        idx_base = list(desc["idx_base"])
        if self.garbage and rng is not None:
            # Fields at and above the order are not used and hold junk
            for m in range(desc["order"] if 2 <= desc["order"] <= 6 else 6, MAX_ORDER):
                extent[m] = int(rng.integers(0, 1 << 32))
                idx_base[m] = int(rng.integers(0, 1 << 63)) | 1
        raw[0x00] = desc["order"] & 0xFF
        raw[0x01] = desc["format"] & 0xFF
        raw[0x02] = desc["cmask"] & 0xFF
        struct.pack_into("<H", raw, 0x04, desc["k"] & 0xFFFF)
        struct.pack_into("<I", raw, 0x08, desc["nnz"] & 0xFFFFFFFF)
        struct.pack_into("<I", raw, 0x0C, self.status_init)
        for m in range(MAX_ORDER):
            struct.pack_into("<I", raw, 0x10 + 4 * m, extent[m] & 0xFFFFFFFF)
            struct.pack_into("<Q", raw, 0x50 + 8 * m, idx_base[m] % ADDR_LIMIT)
        struct.pack_into("<Q", raw, 0x28, desc["val_base"] % ADDR_LIMIT)
        struct.pack_into("<Q", raw, 0x30, desc["b_base"] % ADDR_LIMIT)
        struct.pack_into("<Q", raw, 0x38, desc["b_stride"] % ADDR_LIMIT)
        struct.pack_into("<Q", raw, 0x40, desc["c_base"] % ADDR_LIMIT)
        struct.pack_into("<Q", raw, 0x48, desc["c_stride"] % ADDR_LIMIT)
        return bytes(raw)

    # -------------------------------------------------------------------------
    # Memory image
    # -------------------------------------------------------------------------
    def write_arrays(self, mem):
        for m in range(self.order):
            data = self.idx[:, m].astype("<u4").tobytes()
            if data:
                mem.write(self.idx_base[m], data)
        if self.nnz:
            mem.write(self.val_base, fm.to_bytes(self.val_bits, self.fmt))

    def write_operands(self, mem, rng):
        b_pad = self.b_stride - self.b_row_bytes
        for key, bits in zip(self.b_keys, self.b_bits):
            row = fm.to_bytes(bits, self.fmt)
            if b_pad:
                row += guard_bytes(rng, b_pad)
            mem.write(self.b_addr(key), row)
        c_pad = self.c_stride - self.c_row_bytes
        for row_key, bits in zip(self.c_rows, self.c_bits):
            row = bits.astype("<u4").tobytes()
            if c_pad:
                row += guard_bytes(rng, c_pad)
            mem.write(self.c_addr(row_key), row)

    def array_spans(self):
        spans = [(self.idx_base[m], 4 * self.nnz) for m in range(self.order)]
        spans.append((self.val_base, self.nnz * self.fmt.nbytes))
        return [(addr, size) for addr, size in spans if size > 0]

    # -------------------------------------------------------------------------
    # Expected C over the reached rows
    # -------------------------------------------------------------------------
    def expected(self, chunk=8192):
        okeys = self.okeys()
        ckeys = self.ckeys()
        rows, inverse = np.unique(okeys, return_inverse=True)
        inverse = inverse.reshape(-1)
        count = np.bincount(inverse, minlength=len(rows))
        cpos = np.searchsorted(self.c_rows, rows)
        if len(rows) and (np.any(cpos >= len(self.c_rows))
                          or np.any(self.c_rows[np.minimum(cpos, len(self.c_rows) - 1)] != rows)):
            raise ValueError("C_in is missing a reached row")
        bpos = np.searchsorted(self.b_keys, ckeys)
        if len(ckeys) and (np.any(bpos >= len(self.b_keys))
                           or np.any(self.b_keys[np.minimum(bpos, len(self.b_keys) - 1)] != ckeys)):
            raise ValueError("B is missing a contraction key")
        cin = self.c_values[cpos] if len(rows) else np.zeros((0, self.k))
        if self.fmt.is_int:
            total = cin.astype(np.int64).copy()
            values = fm.decode(self.val_bits, self.fmt)
            bvals = fm.decode(self.b_bits, self.fmt)
            for start in range(0, self.nnz, chunk):
                stop = min(start + chunk, self.nnz)
                prod = values[start:stop, None] * bvals[bpos[start:stop]]
                np.add.at(total, inverse[start:stop], prod)
            return {"rows": rows, "value": fm.wrap_int32(total), "count": count}
        values = fm.decode(self.val_bits, self.fmt)
        bvals = fm.decode(self.b_bits, self.fmt)
        total = cin.astype(np.float64).copy()
        magnitude = np.abs(total)
        with np.errstate(invalid="ignore", over="ignore"):
            for start in range(0, self.nnz, chunk):
                stop = min(start + chunk, self.nnz)
                prod = values[start:stop, None] * bvals[bpos[start:stop]]
                np.add.at(total, inverse[start:stop], prod)
                np.add.at(magnitude, inverse[start:stop], np.abs(prod))
        nterms = count + 2
        return {
            "rows": rows,
            "value": total,
            "magnitude": magnitude,
            "bound": error_bound(total, magnitude, nterms[:, None]),
            "count": count,
        }


def gamma(n):
    nu = np.asarray(n, dtype=np.float64) * fm.UNIT_ROUNDOFF
    return nu / (1.0 - nu)


def error_bound(exact, magnitude, n):
    """gamma_n x (|C_in| + sum |a x b|), with 2^-150 per term below FP32 normals."""
    n = np.asarray(n, dtype=np.float64)
    with np.errstate(invalid="ignore"):
        bound = gamma(n) * magnitude
        tiny = np.abs(exact) < fm.FP32_MIN_NORMAL
    return np.where(tiny, bound + (n - 1) * 2.0 ** -150, bound)


def guard_bytes(rng, count):
    return rng.integers(0, 256, size=count, dtype=np.uint8).tobytes()


# -----------------------------------------------------------------------------
# Descriptor checks
# -----------------------------------------------------------------------------
def check_descriptor(desc):
    """Detail of the first failing check, or DESC_OK."""
    order = desc["order"]
    if not 2 <= order <= 6:
        return FIELD_ORDER
    cmask = desc["cmask"]
    bits = bin(cmask & 0x3F).count("1")
    if bits == 0 or bits > 3 or cmask >> order:
        return FIELD_CMASK
    extents = desc["extent"][:order]
    if any(e == 0 for e in extents):
        return FIELD_EXTENT
    cmodes, fmodes = mode_sets(order, cmask)
    p_c = extent_product(extents, cmodes)
    p_f = extent_product(extents, fmodes)
    if p_c >= KEY_LIMIT or p_f >= KEY_LIMIT:
        return FIELD_KEYWIDTH
    k = desc["k"]
    if k == 0 or k > 512:
        return FIELD_K
    if desc["format"] > 5:
        return FIELD_FORMAT
    bases = [desc["val_base"], desc["b_base"], desc["c_base"]] + desc["idx_base"][:order]
    if any(base % LINE_BYTES for base in bases):
        return FIELD_ALIGN
    nbytes = fm.FORMATS[desc["format"]].nbytes
    b_row = k * nbytes
    c_row = 4 * k
    if (desc["b_stride"] % LINE_BYTES or desc["c_stride"] % LINE_BYTES
            or desc["b_stride"] < b_row or desc["c_stride"] < c_row):
        return FIELD_STRIDE
    nnz = desc["nnz"]
    lasts = [base + 4 * nnz - 1 for base in desc["idx_base"][:order]]
    lasts.append(desc["val_base"] + nnz * nbytes - 1)
    b_last = desc["b_base"] + (p_c - 1) * desc["b_stride"] + b_row - 1
    c_last = desc["c_base"] + (p_f - 1) * desc["c_stride"] + c_row - 1
    lasts += [b_last, c_last]
    if any(last >= ADDR_LIMIT for last in lasts):
        return FIELD_ADDR
    if desc["b_base"] <= c_last and desc["c_base"] <= b_last:
        return FIELD_OVERLAP
    return DESC_OK
