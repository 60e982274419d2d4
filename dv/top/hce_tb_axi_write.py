"""AXI4 write subordinate with per-burst latency, fault ranges and a write monitor.

HceTbAxiWrite takes AW requests as they come, holds each burst for its latency (aclk cycles from
AW acceptance, fixed or random) before it takes the burst's W beats, writes the strobed bytes
into the memory (unless a fault range covers them: then the bytes are dropped and BRESP is
SLVERR or DECERR), and answers B in order. Every contiguous write is checked against the
memory's permitted ranges and reported to the write listeners (the completion consumer and the
latency probe use them). Protocol rules the design must keep are checked per burst: INCR,
full-width beats, at most 16 beats, no 4 KiB crossing, WLAST on the last beat only, write IDs
0x20 + slot below the outstanding limit, and no strobe outside the burst's first/last bytes.
"""

from collections import deque

import cocotb
from cocotb.triggers import Event, ClockCycles
from cocotbext.axi.axi_channels import AxiAWSink, AxiWSink, AxiBSource
from cocotbext.axi.reset import Reset

from hce_tb_clock import HceTbClock

WRITE_ID_BASE = 0x20


class HceTbAxiWrite(Reset):
    """In-order AXI4 write responder on the DUT's AW/W/B channels."""

    def __init__(self, bus, clock, reset, mem, rng, max_outstanding, reset_active_level=False):
        self.clock = clock
        self.mem = mem
        self.rng = rng
        self.max_outstanding = max_outstanding
        self.aw_channel = AxiAWSink(bus.aw, clock, reset, reset_active_level)
        self.aw_channel.queue_occupancy_limit = 4
        self.w_channel = AxiWSink(bus.w, clock, reset, reset_active_level)
        self.w_channel.queue_occupancy_limit = 2
        self.b_channel = AxiBSource(bus.b, clock, reset, reset_active_level)
        self.b_channel.queue_occupancy_limit = 2
        self.byte_lanes = len(self.w_channel.bus.wdata) // 8
        self.size_log2 = (self.byte_lanes - 1).bit_length()
        self.latency = (0, 0)
        self.errors = []
        self.listeners = []           # callables (addr, length, cycle) per burst, after its data
        self.bursts_done = 0
        self.pending = deque()
        self._new_burst = Event()
        self._tasks = []
        self._init_reset(reset, reset_active_level)

    def _handle_reset(self, state):
        if state:
            for task in self._tasks:
                task.cancel()
            self._tasks = []
            self.pending.clear()
            self.aw_channel.clear()
            self.w_channel.clear()
            self.b_channel.clear()
        elif not self._tasks:
            self._tasks = [cocotb.start_soon(self._accept()), cocotb.start_soon(self._serve())]

    def _check(self, awid, addr, length, size, burst):
        where = f"AW id=0x{awid:x} addr=0x{addr:x} len={length} size={size} burst={burst}"
        if burst != 1:
            self.errors.append(f"{where}: burst type is not INCR")
        if size != self.size_log2:
            self.errors.append(f"{where}: AWSIZE is not the full data width")
        if length > 15:
            self.errors.append(f"{where}: more than 16 beats")
        aligned = addr & ~(self.byte_lanes - 1)
        if (aligned & 0xFFF) + (length + 1) * self.byte_lanes > 0x1000:
            self.errors.append(f"{where}: burst crosses a 4 KiB boundary")
        if not WRITE_ID_BASE <= awid < WRITE_ID_BASE + self.max_outstanding:
            self.errors.append(f"{where}: write ID is not 0x20 + slot")

    async def _accept(self):
        while True:
            aw = await self.aw_channel.recv()
            awid = int(aw.awid)
            addr = int(aw.awaddr)
            length = int(aw.awlen)
            self._check(awid, addr, length, int(aw.awsize), int(aw.awburst))
            lat = self.rng.randint(*self.latency)
            self.pending.append((awid, addr, length + 1, HceTbClock.cycle() + lat))
            self._new_burst.set()

    async def _serve(self):
        while True:
            if not self.pending:
                self._new_burst.clear()
                await self._new_burst.wait()
                continue
            awid, addr, beats, ready = self.pending[0]
            now = HceTbClock.cycle()
            if ready > now:
                await ClockCycles(self.clock, ready - now)
            resp = 0
            word = addr & ~(self.byte_lanes - 1)
            lo = hi = None
            for n in range(beats):
                w = await self.w_channel.recv()
                last = int(w.wlast)
                if last != int(n == beats - 1):
                    self.errors.append(f"AW id=0x{awid:x} addr=0x{addr:x}: WLAST={last} on beat"
                                       f" {n} of {beats}")
                strb = int(w.wstrb)
                data = int(w.wdata).to_bytes(self.byte_lanes, "little")
                if n == 0 and strb & ((1 << (addr - word)) - 1):
                    self.errors.append(f"AW id=0x{awid:x} addr=0x{addr:x}: WSTRB 0x{strb:x} "
                                       f"below the burst start address")
                beat_resp = self._write_beat(word + n * self.byte_lanes, strb, data)
                resp = max(resp, beat_resp)
                if strb:
                    first = (strb & -strb).bit_length() - 1
                    top = strb.bit_length()
                    base = word + n * self.byte_lanes
                    lo = base + first if lo is None else lo
                    hi = base + top
            self.pending.popleft()
            self.bursts_done += 1
            cycle = HceTbClock.cycle()
            if lo is not None:
                for listener in list(self.listeners):
                    listener(lo, hi - lo, cycle)
            b = self.b_channel._transaction_obj()
            b.bid = awid
            b.bresp = resp
            await self.b_channel.send(b)

    def _write_beat(self, base, strb, data):
        """Write the strobed bytes of one beat; returns the beat's response."""
        if strb == 0:
            return 0
        start = None
        resp = 0
        for i in range(self.byte_lanes + 1):
            on = i < self.byte_lanes and (strb >> i) & 1
            if on and start is None:
                start = i
            elif not on and start is not None:
                addr = base + start
                length = i - start
                fault = self.mem.fault(addr, length, True)
                if fault:
                    resp = max(resp, fault)
                else:
                    self.mem.check_write(addr, length, f"cycle {HceTbClock.cycle()}")
                    self.mem.write(addr, data[start:i])
                start = None
        return resp
