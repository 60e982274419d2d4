"""AXI4 read subordinate: cocotbext-axi's AxiRamRead, extended to return bursts out of order.

AxiRamRead serves one read burst at a time in arrival order, which never exercises the read
DMA's reordering by ID. HceTbAxiRead keeps AxiRamRead's channels, memory and _read, and replaces
its burst loop: it accepts AR requests as they come (AR backpressure from a pause generator),
gives each burst a latency in aclk cycles from its address handshake to its first R handshake
(fixed or random per burst; with RREADY high the first beat's handshake is exactly that many
cycles after the AR handshake), and once bursts are ready picks the next one at random among the ready bursts whose ID
has no older burst pending (AXI4 keeps order only within one ID). With interleave set, it picks
a burst per beat, so that beats of different IDs interleave as AXI4 allows. A beat whose bytes
touch a fault range of the memory makes _read raise; the beat answers SLVERR or DECERR with
zero data. Protocol rules the design must keep (INCR bursts, full-width beats, at most 16
beats, no 4 KiB crossing, IDs 0 to 15, one burst per ID in flight, no more bursts in flight
than the configuration allows) are checked on every request and recorded as errors.
hold_responses() delays the bursts that read from a range by a number of cycles, or for ever (a
response that never comes, for the response time-out tests); with `beats` given, a held burst
first returns that many beats (at most all but its last) at its normal latency and holds only
the rest (a burst that stops part-way). A held burst keeps its ID in flight, so the ID check
above also finds an ID reused before the late response. error_beats and held_ids note the AXI
ID of every beat answered with an error and of every held burst, as the bus carried them, so
that a test can expect the failing burst's AXI ID without asking the design.
"""

from collections import deque

import cocotb
from cocotb.triggers import Event, First
from cocotbext.axi import AxiRamRead

from hce_tb_clock import HceClockCycles, HceTbClock

MAX_READ_ID = 15   # read IDs 0 to 15, one per read-buffer slot (integration guide)
# aclk cycles from a beat handed to the R source to its handshake with a ready design: the
# latency is counted from the AR handshake to the first R handshake, so this is taken off.
R_PIPE_CYCLES = 2
HOLD_FOR_EVER = 1 << 40        # cycles: a held burst that is served only after clear_holds()


class HceTbBusError(Exception):
    """A beat that the memory answers with an error response (resp: AXI SLVERR or DECERR)."""

    def __init__(self, resp, addr):
        super().__init__(f"bus error {resp} at 0x{addr:x}")
        self.resp = resp


class HceTbAxiRead(AxiRamRead):
    """Out-of-order AXI4 read responder on the DUT's AR/R channels."""

    def __init__(self, bus, clock, reset, mem, rng, max_outstanding):
        self.tb_mem = mem
        self.rng = rng
        self.max_outstanding = max_outstanding
        self.latency = (0, 0)         # aclk cycles from AR handshake to the first beat
        self.reorder = True
        self.interleave = False
        self.errors = []
        self.bursts_served = 0
        self.reordered = 0            # bursts served before an older burst of another ID
        self.pending = []             # bursts in arrival order
        self.ids_in_flight = set()
        self.ar_listeners = []        # callables (addr, length in bytes, cycle) per AR
        self.log_beats = False        # record the address of every beat sent (bandwidth probe)
        self.beat_addrs = deque()
        self._accept_cycles = deque()
        self._new_burst = Event()
        self.holds = []               # (start, end, cycles or None, beats) of held ranges
        self.held_bursts = 0          # bursts accepted that a hold delays
        self.error_beats = []         # (RID, beat address, RRESP) of each beat with an error
        self.held_ids = []            # (ARID, ARADDR) of each burst that a hold delays
        self._tasks = []
        super().__init__(bus, clock, reset, reset_active_level=False, mem=mem.store)
        self.ar_channel.queue_occupancy_limit = 4
        self._stamp_ar_handshakes()

    def _stamp_ar_handshakes(self):
        """Note the aclk cycle of every AR handshake: the sink builds one transaction object
        per handshake, in order."""
        make = self.ar_channel._transaction_obj

        def stamped():
            self._accept_cycles.append(HceTbClock.cycle())
            return make()

        self.ar_channel._transaction_obj = stamped

    async def _read(self, address, length):
        resp = self.tb_mem.fault(address, length, False)
        if resp:
            raise HceTbBusError(resp, address)
        return await super()._read(address, length)

    def _handle_reset(self, state):
        # AxiRamRead's single burst loop is replaced by the accept and serve loops below.
        if state:
            for task in self._tasks:
                task.cancel()
            self._tasks = []
            self.pending = []
            self.ids_in_flight = set()
            self._accept_cycles.clear()
            self.beat_addrs.clear()
            self.ar_channel.clear()
            self.r_channel.clear()
        elif not self._tasks:
            self._tasks = [cocotb.start_soon(self._accept()), cocotb.start_soon(self._serve())]

    def _check(self, arid, addr, length, size, burst):
        where = f"AR id={arid} addr=0x{addr:x} len={length} size={size} burst={burst}"
        if burst != 1:
            self.errors.append(f"{where}: burst type is not INCR")
        if size != self.max_burst_size:
            self.errors.append(f"{where}: ARSIZE is not the full data width")
        if length > 15:
            self.errors.append(f"{where}: more than 16 beats")
        aligned = addr & ~(self.byte_lanes - 1)
        if (aligned & 0xFFF) + (length + 1) * self.byte_lanes > 0x1000:
            self.errors.append(f"{where}: burst crosses a 4 KiB boundary")
        if arid > MAX_READ_ID:
            self.errors.append(f"{where}: read ID above 15")
        if len(self.ids_in_flight) >= self.max_outstanding:
            self.errors.append(f"{where}: more read bursts in flight than the configuration "
                               f"allows ({self.max_outstanding})")
        if arid in self.ids_in_flight:
            self.errors.append(f"{where}: ID reused while a burst of that ID is in flight")

    async def _accept(self):
        while True:
            ar = await self.ar_channel.recv()
            accepted = self._accept_cycles.popleft() if self._accept_cycles else \
                HceTbClock.cycle()
            arid = int(ar.arid)
            addr = int(ar.araddr)
            length = int(ar.arlen)
            self._check(arid, addr, length, int(ar.arsize), int(ar.arburst))
            for listener in list(self.ar_listeners):
                listener(addr, (length + 1) * self.byte_lanes - (addr % self.byte_lanes),
                         accepted)
            self.ids_in_flight.add(arid)
            ready = accepted + self.rng.randint(*self.latency) - R_PIPE_CYCLES
            extra, first = self._held(addr, length + 1)
            beat_addr = addr & ~(self.byte_lanes - 1)
            burst = {"id": arid, "addr": beat_addr, "beats": length + 1, "sent": 0,
                     "ready": ready + extra if first == 0 else ready, "held": extra > 0}
            if extra:
                self.held_bursts += 1
                self.held_ids.append((arid, addr))
            if first:
                # Served up to `first` beats, then not ready again until `resume`.
                burst["stop_at"] = first
                burst["resume"] = ready + extra
            self.pending.append(burst)
            self._new_burst.set()

    def hold_responses(self, start, length, cycles=None, beats=0):
        """Hold the R beats of every burst that reads from [start, start + length) for
        `cycles` more cycles, or for ever (None); with `beats`, the burst's first beats (at
        most all but its last) come at the normal latency and only the rest are held."""
        self.holds.append((start, start + length, cycles, beats))

    def clear_holds(self):
        """End every hold: a burst held for ever is served from now on."""
        self.holds = []
        now = HceTbClock.cycle()
        for b in self.pending:
            b["ready"] = min(b["ready"], now)
            if "resume" in b:
                b["resume"] = min(b["resume"], now)
        self._new_burst.set()

    def held_pending(self):
        """Bursts that a hold delayed and whose last beat has not been sent yet."""
        return sum(1 for b in self.pending if b["held"])

    def _held(self, addr, beats):
        """(extra cycles, beats served before the hold) of a burst; (0, 0) if not held."""
        lo = addr
        hi = (addr & ~(self.byte_lanes - 1)) + beats * self.byte_lanes
        extra = 0
        first = None
        for start, end, cycles, before in self.holds:
            if start < hi and lo < end:
                extra = max(extra, HOLD_FOR_EVER if cycles is None else cycles)
                first = before if first is None else min(first, before)
        if not extra:
            return 0, 0
        return extra, min(first, beats - 1)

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
                    await First(HceClockCycles(self.clock, max(1, wait)),
                                self._new_burst.wait())
                    continue
                pick = self.rng.choice(ready) if self.reorder else ready[0]
                if pick["sent"] == 0 and pick is not self.pending[0]:
                    self.reordered += 1
                current = pick
            await self._send_beat(current)
            if current.get("stop_at") == current["sent"]:
                # A burst that stops part-way: the rest of its beats wait for the hold.
                del current["stop_at"]
                current["ready"] = current.pop("resume")
                current = None
            elif current["sent"] == current["beats"]:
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
        try:
            data = await self._read(addr, self.byte_lanes)
            r.rresp = 0
            r.rdata = int.from_bytes(data, "little")
        except HceTbBusError as err:
            r.rresp = err.resp
            r.rdata = 0
            self.error_beats.append((b["id"], addr, err.resp))
        if self.log_beats:
            self.beat_addrs.append(addr)
        await self.r_channel.send(r)
