# =============================================================================
# memory.py : sparse line memory and the mem.hex format
# =============================================================================

import numpy as np

LINE_BYTES = 64
ADDR_MASK = (1 << 64) - 1


def line_of(addr):
    return addr & ~(LINE_BYTES - 1)


class Memory:
    """Byte memory held as 64-byte lines; absent lines read as zero."""

    def __init__(self):
        self.lines = {}

    def copy(self):
        other = Memory()
        other.lines = {addr: data.copy() for addr, data in self.lines.items()}
        return other

    def _line(self, addr, create):
        line = self.lines.get(addr)
        if line is None and create:
            line = np.zeros(LINE_BYTES, dtype=np.uint8)
            self.lines[addr] = line
        return line

    def write(self, addr, data):
        data = np.frombuffer(bytes(data), dtype=np.uint8)
        pos = 0
        while pos < len(data):
            base = line_of(addr + pos)
            ofs = addr + pos - base
            take = min(LINE_BYTES - ofs, len(data) - pos)
            self._line(base, True)[ofs:ofs + take] = data[pos:pos + take]
            pos += take

    def read(self, addr, nbytes):
        out = np.zeros(nbytes, dtype=np.uint8)
        pos = 0
        while pos < nbytes:
            base = line_of(addr + pos)
            ofs = addr + pos - base
            take = min(LINE_BYTES - ofs, nbytes - pos)
            line = self.lines.get(base)
            if line is not None:
                out[pos:pos + take] = line[ofs:ofs + take]
            pos += take
        return out.tobytes()

    def read_u32(self, addr):
        return int.from_bytes(self.read(addr, 4), "little")

    def has_line(self, addr):
        return addr in self.lines

    def merge(self, other):
        for addr, data in other.lines.items():
            self.lines[addr] = data.copy()

    # -------------------------------------------------------------------------
    # mem.hex lines: ADDR (16 hex digits) and DATA (128 hex digits, byte 0
    # rightmost)
    # -------------------------------------------------------------------------
    def save_hex(self, path, addrs=None):
        addrs = sorted(self.lines) if addrs is None else addrs
        with open(path, "w") as out:
            for addr in addrs:
                data = self.lines.get(addr)
                if data is None:
                    data = np.zeros(LINE_BYTES, dtype=np.uint8)
                out.write("%016x %s\n" % (addr, data[::-1].tobytes().hex()))

    @staticmethod
    def load_hex(path):
        mem = Memory()
        with open(path) as src:
            for number, text in enumerate(src, 1):
                text = text.strip()
                if not text or text.startswith("#"):
                    continue
                fields = text.split()
                if len(fields) != 2 or len(fields[1]) != 2 * LINE_BYTES:
                    raise ValueError("%s:%d: malformed line" % (path, number))
                addr = int(fields[0], 16)
                if addr % LINE_BYTES:
                    raise ValueError("%s:%d: address not line aligned" % (path, number))
                data = bytes.fromhex(fields[1])[::-1]
                mem.lines[addr] = np.frombuffer(data, dtype=np.uint8).copy()
        return mem


def line_range(addr, nbytes):
    """Line addresses covering [addr, addr + nbytes)."""
    if nbytes <= 0:
        return []
    first = line_of(addr)
    last = line_of(addr + nbytes - 1)
    return list(range(first, last + LINE_BYTES, LINE_BYTES))


def merge_ranges(line_addrs, gap_lines=8):
    """Group line addresses into (start, bytes) runs, bridging small gaps."""
    runs = []
    for addr in sorted(set(line_addrs)):
        if runs and addr - (runs[-1][0] + runs[-1][1]) <= gap_lines * LINE_BYTES:
            runs[-1][1] = addr + LINE_BYTES - runs[-1][0]
        else:
            runs.append([addr, LINE_BYTES])
    return [(start, size) for start, size in runs]
