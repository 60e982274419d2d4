"""AXI4 read subordinate that returns bursts of different IDs out of order.

cocotbext-axi's AxiRam serves one read burst at a time in arrival order, which never exercises
the read DMA's reordering by ID. HceTbAxiRead accepts AR requests as they come (AR backpressure
from a pause generator), gives each burst a latency in aclk cycles (fixed or random per burst),
and once bursts are ready picks the next one at random among the ready bursts whose ID has no
older burst pending (AXI4 keeps order only within one ID). With interleave set, it picks a burst
per beat, so that beats of different IDs interleave as AXI4 allows. Beats touching a fault range
of the memory answer SLVERR or DECERR (data then zero). Protocol rules the design must keep
(INCR bursts, full-width beats, at most 16 beats, no 4 KiB crossing, IDs below the outstanding
limit, one burst per ID in flight) are checked on every request and recorded as errors.
"""

from collections import deque

import cocotb
from cocotb.triggers import Event, First, ClockCycles
from cocotbext.axi.axi_channels import AxiARSink, AxiRSource
from cocotbext.axi.reset import Reset

from hce_tb_clock import HceTbClock


class HceTbAxiRead(Reset):
    """Out-of-order AXI4 read responder on the DUT's AR/R channels."""

    def __init__(self, bus, clock, reset, mem, rng, max_outstanding, reset_active_level=False):
        self.clock = clock
        self.mem = mem
        self.rng = rng
        self.max_outstanding = max_outstanding
        self.ar_channel = AxiARSink(bus.ar, clock, reset, reset_active_level)
        self.ar_channel.queue_occupancy_limit = 4
        self.r_channel = AxiRSource(bus.r, clock, reset, reset_active_level)
        self.r_channel.queue_occupancy_limit = 2
        self.byte_lanes = len(self.r_channel.bus.rdata) // 8
        self.size_log2 = (self.byte_lanes - 1).bit_length()
        self.latency = (0, 0)         # aclk cycles from AR acceptance to the first beat
        self.reorder = True
        self.interleave = False
        self.errors = []
        self.bursts_served = 0
        self.reordered = 0            # bursts served before an older burst of another ID
        self.pending = []             # bursts in arrival order
        self.ids_in_flight = set()
        self._new_burst = Event()
        self._tasks = []
        self._init_reset(reset, reset_active_level)

    def _handle_reset(self, state):
        if state:
            for task in self._tasks:
                task.cancel()
            self._tasks = []
            self.pending = []
            self.ids_in_flight = set()
            self.ar_channel.clear()
            self.r_channel.clear()
        elif not self._tasks:
            self._tasks = [cocotb.start_soon(self._accept()), cocotb.start_soon(self._serve())]

    def _check(self, arid, addr, length, size, burst):
        where = f"AR id={arid} addr=0x{addr:x} len={length} size={size} burst={burst}"
        if burst != 1:
            self.errors.append(f"{where}: burst type is not INCR")
        if size != self.size_log2:
            self.errors.append(f"{where}: ARSIZE is not the full data width")
        if length > 15:
            self.errors.append(f"{where}: more than 16 beats")
        aligned = addr & ~(self.byte_lanes - 1)
        if (aligned & 0xFFF) + (length + 1) * self.byte_lanes > 0x1000:
            self.errors.append(f"{where}: burst crosses a 4 KiB boundary")
        if arid >= self.max_outstanding:
            self.errors.append(f"{where}: read ID above the outstanding-burst limit")
        if arid in self.ids_in_flight:
            self.errors.append(f"{where}: ID reused while a burst of that ID is in flight")

    async def _accept(self):
        while True:
            ar = await self.ar_channel.recv()
            arid = int(ar.arid)
            addr = int(ar.araddr)
            length = int(ar.arlen)
            size = int(ar.arsize)
            burst = int(ar.arburst)
            self._check(arid, addr, length, size, burst)
            self.ids_in_flight.add(arid)
            lat = self.rng.randint(*self.latency)
            beat_addr = addr & ~(self.byte_lanes - 1)
            self.pending.append({"id": arid, "addr": beat_addr, "beats": length + 1, "sent": 0,
                                 "ready": HceTbClock.cycle() + lat})
            self._new_burst.set()

    def _eligible(self, now):
        seen = set()
        ready = []
        for b in self.pending:
            if b["id"] in seen:
                continue
            seen.add(b["id"])
            if b["ready"] <= now:
                ready.append(b)
        return ready

    async def _serve(self):
        current = None
        while True:
            if not self.pending:
                self._new_burst.clear()
                await self._new_burst.wait()
                continue
            now = HceTbClock.cycle()
            if current is None or self.interleave:
                ready = self._eligible(now)
                if not ready:
                    wait = min(b["ready"] for b in self.pending) - now
                    self._new_burst.clear()
                    await First(ClockCycles(self.clock, max(1, wait)), self._new_burst.wait())
                    continue
                if current is not None and current in ready and not self.interleave:
                    pick = current
                else:
                    pick = self.rng.choice(ready) if self.reorder else ready[0]
                if pick["sent"] == 0 and pick is not self.pending[0]:
                    self.reordered += 1
                current = pick
            await self._send_beat(current)
            if current["sent"] == current["beats"]:
                self.pending.remove(current)
                self.ids_in_flight.discard(current["id"])
                self.bursts_served += 1
                current = None

    async def _send_beat(self, b):
        addr = b["addr"] + b["sent"] * self.byte_lanes
        r = self.r_channel._transaction_obj()
        r.rid = b["id"]
        b["sent"] += 1
        r.rlast = int(b["sent"] == b["beats"])
        resp = self.mem.fault(addr, self.byte_lanes, False)
        if resp:
            r.rresp = resp
            r.rdata = 0
        else:
            r.rresp = 0
            r.rdata = int.from_bytes(self.mem.read(addr, self.byte_lanes), "little")
        await self.r_channel.send(r)
