"""Byte memory behind the AXI4 subordinate models, with buffer allocation and fault ranges.

HceTbMemory holds the bytes (a sparse 64-bit address space), hands out buffers with guard bands
(so that a stray or overlong write lands in bytes nobody owns), keeps the address ranges that
answer SLVERR or DECERR, and the ranges the design may write (completion rings, and the output
buffer of each job in flight). Every write the write model performs is checked against those
ranges; a write outside them is recorded as an error.
"""

from cocotbext.axi.sparse_memory import SparseMemory

AXI_OKAY = 0
AXI_SLVERR = 2
AXI_DECERR = 3

GUARD_BYTES = 64
GUARD_FILL = 0xA5
# Buffers live above 4 GiB so that every upper address half (SQ_BASE_HI, descriptor address
# bytes 4..7) is exercised.
BUFFER_BASE = 0x0000_0012_3400_0000


class HceTbMemory:
    """Sparse memory, allocator, fault map and write permission map."""

    def __init__(self, rng, base=BUFFER_BASE):
        # cocotbext-axi's Memory takes len() of the store, which must fit in a Python index:
        # 2^62 bytes cover every buffer the tests place (addresses wrap modulo the size).
        self.store = SparseMemory(2 ** 62)
        self.rng = rng
        self.next_free = base
        self.faults = []          # (start, end, resp, is_write)
        self.writable = {}        # key -> (start, end, label)
        self.errors = []          # stray writes
        self.write_listeners = []  # callables (addr, data) after each contiguous write

    # ---- bytes ------------------------------------------------------------------------------
    def read(self, addr, length):
        return self.store.read(addr, length)

    def write(self, addr, data):
        self.store.write(addr, bytes(data))

    # ---- allocation -------------------------------------------------------------------------
    def alloc(self, length, align=1, offset=None, fill=None, max_offset=63):
        """Reserve a buffer of `length` bytes with guard bands on both sides.

        The start is `align`-aligned plus `offset` bytes (random 0..max_offset when None and
        align is 1, so that buffers are byte-unaligned). The buffer is filled with `fill`
        bytes (or random bytes when fill is None); the guard bands with GUARD_FILL.
        """
        start = self.next_free + GUARD_BYTES
        if align > 1:
            start = (start + align - 1) // align * align
            offset = offset or 0
        else:
            start = (start + 63) // 64 * 64
            if offset is None:
                offset = self.rng.randint(0, max_offset)
        start += offset
        self.write(start - GUARD_BYTES, bytes([GUARD_FILL]) * GUARD_BYTES)
        if fill is None:
            self.write(start, self.rng.randbytes(length))
        else:
            self.write(start, bytes([fill]) * length)
        self.write(start + length, bytes([GUARD_FILL]) * GUARD_BYTES)
        self.next_free = start + length + GUARD_BYTES
        return start

    def skip_to_page(self, page_offset):
        """Move the allocator so that the next buffer starts near a 4 KiB boundary."""
        page = (self.next_free + 0xFFF) // 0x1000 * 0x1000
        self.next_free = page + page_offset - GUARD_BYTES

    # ---- faults -----------------------------------------------------------------------------
    def add_fault(self, start, length, resp, is_write):
        self.faults.append((start, start + length, resp, is_write))

    def clear_faults(self):
        self.faults.clear()

    def fault(self, addr, length, is_write):
        """Worst response of any fault range that overlaps [addr, addr + length)."""
        worst = AXI_OKAY
        end = addr + length
        for start, stop, resp, wr in self.faults:
            if wr == is_write and start < end and addr < stop:
                worst = max(worst, resp)
        return worst

    # ---- write permissions ------------------------------------------------------------------
    def allow_write(self, key, start, length, label):
        if length > 0:
            self.writable[key] = (start, start + length, label)

    def revoke_write(self, key):
        self.writable.pop(key, None)

    def revoke_all(self):
        self.writable.clear()

    def check_write(self, addr, length, when):
        """Record an error for every part of [addr, addr + length) that no range allows."""
        end = addr + length
        for start, stop, _ in self.writable.values():
            if start <= addr and end <= stop:
                return True
        # Slow path: a write may span two adjacent permitted ranges (never in practice).
        cur = addr
        while cur < end:
            hit = None
            for start, stop, _ in self.writable.values():
                if start <= cur < stop:
                    hit = stop
                    break
            if hit is None:
                self.errors.append(f"stray write of {length} bytes at 0x{addr:x} (byte 0x{cur:x}"
                                   f" is in no completion ring or output buffer of a job in "
                                   f"flight) at {when}")
                return False
            cur = hit
        return True
