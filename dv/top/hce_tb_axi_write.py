"""AXI4 write subordinate: cocotbext-axi's AW, W and B channels with an out-of-order responder.

AxiRamWrite serves one write burst at a time (AW, its W beats, then B, in order), which never
fills the write DMA's outstanding slots or reorders its responses. HceTbAxiWrite keeps
AxiRamWrite's channels and replaces its burst loop with three loops:

* AW: every address is accepted as it comes (AW backpressure from a pause generator) and
  checked (INCR, full-width beats, at most 16 beats, no 4 KiB crossing, write IDs 0x20 + slot,
  no ID reused while its burst is in flight, no more bursts in flight than the configuration
  allows).
* W: beats are taken as they come (no stall beyond the pause generator), before or after
  their AW, and matched to the bursts in AW order, as AXI4 requires. Each beat is checked
  (WLAST on the last beat only, no strobe below the burst's start, a burst begun at most
  W_LEAD_MAX bursts ahead of its AW handshake).
  Strobed bytes that touch a fault range of the memory are dropped and turn the burst's
  response into SLVERR or DECERR; the others are checked against the memory's permitted
  ranges.
* B: a burst's response is due at the later of `latency` cycles after its AW handshake and
  `resp_latency` cycles after its last W handshake (each a (min, max) range drawn per burst;
  with BREADY high and no pause the B handshake is exactly that cycle). Among the due
  responses one is picked at random (`reorder`) or the oldest first. hold_responses() delays
  the responses of the bursts that write into a range by a number of cycles, or for ever
  (a response that never comes, for the response time-out tests).

Two AW modes (set_aw_mode) model subordinates that AXI4 allows (AMBA AXI and ACE Protocol
Specification, section A3.3.1): "wait_w" raises AWREADY only while more W bursts have begun
(a W beat taken) than AWs have been taken, a subordinate that waits for WVALID before AWREADY,
which deadlocks a manager that holds W until its AW handshake; "w_early" holds AWREADY low for
`aw_hold` cycles after every AW handshake while W is taken at once, so W runs far ahead of its
address. Either combines with the AW pause generator.

A burst's bytes reach the memory only when its response is sent, as behind a posted-write
interconnect, where data is guaranteed visible only at its B: a completion record written
before the write responses of its job's data finds an output buffer that does not yet hold
the data, and the scoreboards report it. The write listeners (the completion consumer and the
latency probe) get the byte ranges each burst wrote at that moment (bytes dropped for a fault
are not reported: a completion record whose write failed is never seen by software). With
`beat_visible` set, each beat's bytes reach the memory, and the listeners, as soon as the beat
is matched to its AW instead: AXI gives another reader no order among the beats of a burst
before its response, and a reader that polls memory may see the first beat of a burst alone.
"""

from collections import deque
import logging

import cocotb
from cocotb.triggers import Event, First
from cocotbext.axi import AxiRamWrite

from hce_tb_axi_read import HceTbBusError
from hce_tb_clock import HceClockCycles, HceTbClock
from hce_tb_memory import AXI_DECERR, AXI_OKAY

WRITE_ID_BASE = 0x20
# aclk cycles from a response handed to the B source to its handshake with a ready design: the
# latencies are counted to the B handshake, so this is taken off.
B_PIPE_CYCLES = 2
# A held response that never comes is due this many cycles later (past any test's end).
HOLD_FOR_EVER = 1 << 40
# W beats the sink takes ahead of the responder: enough that WREADY drops only under a pause.
W_QUEUE_BEATS = 32
# W bursts the write DMA may begin before their AW handshake: a burst is granted only with room
# in its two-entry AW register slice (doc/wdma.rst, "W channel").
W_LEAD_MAX = 2


class HceTbAxiWrite(AxiRamWrite):
    """Out-of-order AXI4 write responder on the DUT's AW/W/B channels."""

    def __init__(self, bus, clock, reset, mem, rng, max_outstanding):
        self.tb_mem = mem
        self.rng = rng
        self.max_outstanding = max_outstanding
        self.latency = (0, 0)         # aclk cycles from AW handshake to B handshake, at least
        self.resp_latency = (0, 0)    # aclk cycles from last W handshake to B handshake
        self.reorder = True
        self.errors = []
        self.listeners = []           # callables (addr, length, cycle) per burst, at its B
        self.aw_listeners = []        # callables (addr, beats, cycle) per AW handshake
        self.bursts_done = 0
        self.reordered = 0            # responses sent ahead of an older due or pending one
        self.max_in_flight = 0        # most bursts seen between AW handshake and B
        self._aw_cycles = deque()
        self._w_cycles = deque()
        self._bursts = deque()        # AW taken, W not complete, in AW order
        self._responses = []          # W complete, B not sent, in completion order
        self._ids_in_flight = set()
        self.holds = []               # (start, end, extra cycles or None): B responses held
        self._aw_event = Event()
        self._resp_event = Event()
        self._tasks = []
        self.beat_visible = False     # commit each beat when matched, not at the burst's B
        self.aw_mode = None           # None, "wait_w" or "w_early" (set_aw_mode)
        self.aw_hold = (20, 60)       # "w_early": AWREADY low this many cycles after an AW
        self.aw_taken = 0             # AW handshakes
        self.w_begun = 0              # W bursts of which a beat has been taken
        self.w_lead_max = 0           # most W bursts begun ahead of their AW handshake
        self._w_in_burst = False
        super().__init__(bus, clock, reset, reset_active_level=False, mem=mem.store)
        self.log.setLevel(logging.ERROR)
        self.aw_channel.queue_occupancy_limit = 4
        self.w_channel.queue_occupancy_limit = W_QUEUE_BEATS
        self._stamp_handshakes()

    def _stamp_handshakes(self):
        """Note the aclk cycle of every AW and W handshake: each sink builds one transaction
        object per handshake, in order."""
        for channel, stamps in ((self.aw_channel, self._aw_cycles),
                                (self.w_channel, self._w_cycles)):
            make = channel._transaction_obj

            def stamped(make=make, stamps=stamps, is_aw=channel is self.aw_channel):
                stamps.append(HceTbClock.cycle())
                if is_aw:
                    self.aw_taken += 1
                return make()

            channel._transaction_obj = stamped

    def set_aw_mode(self, mode, hold=None):
        """AWREADY rule (None, "wait_w", "w_early"); the AW pause generator, set before or
        after, is combined with it."""
        assert mode in (None, "wait_w", "w_early"), mode
        self.aw_mode = mode
        if hold is not None:
            self.aw_hold = hold
        channel = self.aw_channel
        if not hasattr(self, "_aw_set_pause"):
            self._aw_set_pause = channel.set_pause_generator
            channel.set_pause_generator = self._set_aw_pause
        self._set_aw_pause(getattr(self, "_aw_user_pause", None))

    def _set_aw_pause(self, generator=None):
        self._aw_user_pause = generator
        self._aw_set_pause(self._aw_gate(generator))

    def _aw_gate(self, user):
        """Pause value of AWREADY per cycle: the user's pause OR the mode's rule."""
        seen = self.aw_taken
        hold = self.rng.randint(*self.aw_hold) if self.aw_mode == "w_early" else 0
        while True:
            paused = next(user) if user is not None else False
            if self.aw_mode == "wait_w":
                paused = paused or self.w_begun <= self.aw_taken
            elif self.aw_mode == "w_early":
                if self.aw_taken != seen:
                    seen = self.aw_taken
                    hold = self.rng.randint(*self.aw_hold)
                if hold > 0:
                    hold -= 1
                    paused = True
            yield paused

    def _handle_reset(self, state):
        # AxiRamWrite's single burst loop is replaced by the three loops below.
        if state:
            for task in self._tasks:
                task.cancel()
            self._tasks = []
            self._aw_cycles.clear()
            self._w_cycles.clear()
            self._bursts.clear()
            self._responses = []
            self._ids_in_flight = set()
            self.aw_taken = 0
            self.w_begun = 0
            self._w_in_burst = False
            self.aw_channel.clear()
            self.w_channel.clear()
            self.b_channel.clear()
        elif not self._tasks:
            self._tasks = [cocotb.start_soon(self._accept_aw()),
                           cocotb.start_soon(self._accept_w()),
                           cocotb.start_soon(self._respond())]

    def _check(self, awid, addr, length, size, burst):
        where = f"AW id=0x{awid:x} addr=0x{addr:x} len={length} size={size} burst={burst}"
        if burst != 1:
            self.errors.append(f"{where}: burst type is not INCR")
        if size != self.max_burst_size:
            self.errors.append(f"{where}: AWSIZE is not the full data width")
        if length > 15:
            self.errors.append(f"{where}: more than 16 beats")
        aligned = addr & ~(self.byte_lanes - 1)
        if (aligned & 0xFFF) + (length + 1) * self.byte_lanes > 0x1000:
            self.errors.append(f"{where}: burst crosses a 4 KiB boundary")
        if not WRITE_ID_BASE <= awid < WRITE_ID_BASE + self.max_outstanding:
            self.errors.append(f"{where}: write ID is not 0x20 + slot")
        if awid in self._ids_in_flight:
            self.errors.append(f"{where}: ID reused while a burst of that ID is in flight")
        if len(self._ids_in_flight) >= self.max_outstanding:
            self.errors.append(f"{where}: more write bursts in flight than the configuration "
                               f"allows ({self.max_outstanding})")

    async def _accept_aw(self):
        while True:
            aw = await self.aw_channel.recv()
            cycle = self._aw_cycles.popleft() if self._aw_cycles else HceTbClock.cycle()
            awid = int(aw.awid)
            addr = int(aw.awaddr)
            length = int(aw.awlen)
            self._check(awid, addr, length, int(aw.awsize), int(aw.awburst))
            for listener in list(self.aw_listeners):
                listener(addr, length + 1, cycle)
            self._ids_in_flight.add(awid)
            self.max_in_flight = max(self.max_in_flight, len(self._ids_in_flight))
            self._bursts.append({"id": awid, "addr": addr, "beats": length + 1, "seen": 0,
                                 "aw_cycle": cycle, "ops": [], "resp": AXI_OKAY, "ready": 0})
            self._aw_event.set()

    async def _accept_w(self):
        while True:
            w = await self.w_channel.recv()
            cycle = self._w_cycles.popleft() if self._w_cycles else HceTbClock.cycle()
            if not self._w_in_burst:
                self.w_begun += 1
                lead = self.w_begun - self.aw_taken
                self.w_lead_max = max(self.w_lead_max, lead)
                if lead > W_LEAD_MAX:
                    self.errors.append(f"W burst {self.w_begun} begun at cycle {cycle} with "
                                       f"{self.aw_taken} AWs taken: more than {W_LEAD_MAX} "
                                       f"bursts ahead of its AW")
            self._w_in_burst = not int(w.wlast)
            while not self._bursts:
                self._aw_event.clear()
                await self._aw_event.wait()
            b = self._bursts[0]
            where = f"AW id=0x{b['id']:x} addr=0x{b['addr']:x}"
            n = b["seen"]
            b["seen"] += 1
            last = int(w.wlast)
            if last != int(n == b["beats"] - 1):
                self.errors.append(f"{where}: WLAST={last} on beat {n} of {b['beats']}")
            strb = int(w.wstrb)
            word = b["addr"] & ~(self.byte_lanes - 1)
            if n == 0 and strb & ((1 << (b["addr"] - word)) - 1):
                self.errors.append(f"{where}: WSTRB 0x{strb:x} below the burst start address")
            self._take_beat(b, word + n * self.byte_lanes, int(w.wdata), strb, cycle)
            if n == b["beats"] - 1:
                self._bursts.popleft()
                b["ready"] = max(b["aw_cycle"] + self.rng.randint(*self.latency),
                                 cycle + self.rng.randint(*self.resp_latency)) - B_PIPE_CYCLES
                b["ready"] += self._held_cycles(b)
                self._responses.append(b)
                self._resp_event.set()

    def hold_responses(self, start, length, cycles=None):
        """Hold the B response of every burst that writes into [start, start + length) for
        `cycles` more cycles, or for ever (None): a response that does not come."""
        self.holds.append((start, start + length, cycles))

    def clear_holds(self):
        self.holds = []

    def _held_cycles(self, b):
        lo = b["addr"]
        hi = (lo & ~(self.byte_lanes - 1)) + b["beats"] * self.byte_lanes
        extra = 0
        for start, end, cycles in self.holds:
            if start < hi and lo < end:
                extra = max(extra, HOLD_FOR_EVER if cycles is None else cycles)
        return extra

    def _take_beat(self, b, base, data, strb, cycle):
        """Keep the strobed byte runs of one beat for the burst's commit at its B."""
        data = data.to_bytes(self.byte_lanes, "little")
        lane = 0
        while lane < self.byte_lanes:
            if not strb >> lane & 1:
                lane += 1
                continue
            end = lane
            while end < self.byte_lanes and strb >> end & 1:
                end += 1
            addr = base + lane
            fault = self.tb_mem.fault(addr, end - lane, True)
            if fault:
                b["resp"] = max(b["resp"], fault)
            else:
                self.tb_mem.check_write(addr, end - lane, f"cycle {cycle}")
                if self.beat_visible:
                    self.tb_mem.write(addr, data[lane:end])
                    for listener in list(self.listeners):
                        listener(addr, end - lane, HceTbClock.cycle())
                else:
                    b["ops"].append((addr, data[lane:end]))
            lane = end

    async def _respond(self):
        while True:
            if not self._responses:
                self._resp_event.clear()
                await self._resp_event.wait()
                continue
            now = HceTbClock.cycle()
            due = [b for b in self._responses if b["ready"] <= now]
            if not due:
                wait = min(b["ready"] for b in self._responses) - now
                self._resp_event.clear()
                await First(HceClockCycles(self.clock, max(1, wait)),
                            self._resp_event.wait())
                continue
            pick = self.rng.choice(due) if self.reorder else due[0]
            if pick is not self._responses[0]:
                self.reordered += 1
            self._responses.remove(pick)
            await self._send_response(pick)

    async def _send_response(self, b):
        runs = []
        for addr, data in b["ops"]:
            self.tb_mem.write(addr, data)
            if runs and runs[-1][1] == addr:
                runs[-1][1] = addr + len(data)
            else:
                runs.append([addr, addr + len(data)])
        self._ids_in_flight.discard(b["id"])
        self.bursts_done += 1
        cycle = HceTbClock.cycle()
        for lo, hi in runs:
            for listener in list(self.listeners):
                listener(lo, hi - lo, cycle)
        resp = self.b_channel._transaction_obj()
        resp.bid = b["id"]
        resp.bresp = b["resp"]
        await self.b_channel.send(resp)

    async def _write(self, address, data):
        # Not used: bytes are committed by _send_response. Kept so that no path of
        # AxiRamWrite writes around the fault and permission checks.
        raise HceTbBusError(AXI_DECERR, address)
