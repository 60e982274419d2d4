"""AXI4 write subordinate: cocotbext-axi's AxiRamWrite with latency, faults and a write monitor.

AxiRamWrite serves one write burst at a time: AW, its W beats, then B, in order. HceTbAxiWrite
wraps its channels. The AW receive holds each burst for its latency (aclk cycles from the AW
handshake to the B handshake, fixed or random per burst; the B comes later only when the W
beats do) before the burst's W beats are taken from the sink, and checks the burst (INCR,
full-width beats, at most 16 beats, no 4 KiB crossing, write IDs 0x20 + slot below the
outstanding limit). The W receive checks WLAST on the last beat only and no strobe below
the burst's start address. _write raises for bytes in a fault range of the memory (AxiRamWrite
then answers SLVERR and drops them); the B send turns the response into DECERR where a DECERR
range was hit. Every write is checked against the memory's permitted ranges, and the write
listeners (the completion consumer and the latency probe) get each burst's written byte range
after its data, before its B.
"""

from collections import deque
import logging

from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiRamWrite

from hce_tb_axi_read import HceTbBusError
from hce_tb_clock import HceTbClock
from hce_tb_memory import AXI_DECERR

WRITE_ID_BASE = 0x20
# aclk cycles from a response handed to the B source to its handshake with a ready design: the
# latency is counted from the AW handshake to the B handshake, so this is taken off.
B_PIPE_CYCLES = 2


class HceTbAxiWrite(AxiRamWrite):
    """In-order AXI4 write responder on the DUT's AW/W/B channels."""

    def __init__(self, bus, clock, reset, mem, rng, max_outstanding):
        self.tb_mem = mem
        self.rng = rng
        self.max_outstanding = max_outstanding
        self.latency = (0, 0)
        self.errors = []
        self.listeners = []           # callables (addr, length, cycle) per burst, after its data
        self.bursts_done = 0
        self._accept_cycles = deque()
        self._burst = None
        super().__init__(bus, clock, reset, reset_active_level=False, mem=mem.store)
        # AxiRamWrite warns on every write that _write refuses: those are the injected faults.
        self.log.setLevel(logging.ERROR)
        self.aw_channel.queue_occupancy_limit = 4
        self._wrap_channels()

    def _wrap_channels(self):
        make_aw = self.aw_channel._transaction_obj
        recv_aw = self.aw_channel.recv
        recv_w = self.w_channel.recv
        send_b = self.b_channel.send

        def stamped_aw():
            self._accept_cycles.append(HceTbClock.cycle())
            return make_aw()

        async def aw_with_latency():
            aw = await recv_aw()
            accepted = self._accept_cycles.popleft() if self._accept_cycles else \
                HceTbClock.cycle()
            awid = int(aw.awid)
            addr = int(aw.awaddr)
            length = int(aw.awlen)
            self._check(awid, addr, length, int(aw.awsize), int(aw.awburst))
            self._burst = {"id": awid, "addr": addr, "beats": length + 1, "seen": 0,
                           "lo": None, "hi": None, "decerr": False}
            wait = (accepted + self.rng.randint(*self.latency) - B_PIPE_CYCLES
                    - HceTbClock.cycle())
            if wait > 0:
                await ClockCycles(self.clock, wait)
            return aw

        async def w_checked():
            w = await recv_w()
            b = self._burst
            n = b["seen"]
            b["seen"] += 1
            last = int(w.wlast)
            if last != int(n == b["beats"] - 1):
                self.errors.append(f"AW id=0x{b['id']:x} addr=0x{b['addr']:x}: WLAST={last} "
                                   f"on beat {n} of {b['beats']}")
                w.wlast = int(n == b["beats"] - 1)
            strb = int(w.wstrb)
            word = b["addr"] & ~(self.byte_lanes - 1)
            if n == 0 and strb & ((1 << (b["addr"] - word)) - 1):
                self.errors.append(f"AW id=0x{b['id']:x} addr=0x{b['addr']:x}: WSTRB "
                                   f"0x{strb:x} below the burst start address")
            if strb:
                base = word + n * self.byte_lanes
                if b["lo"] is None:
                    b["lo"] = base + (strb & -strb).bit_length() - 1
                b["hi"] = base + strb.bit_length()
            return w

        async def b_after_data(resp):
            b = self._burst
            if b is not None:
                if b["decerr"]:
                    resp.bresp = AXI_DECERR
                self.bursts_done += 1
                if b["lo"] is not None:
                    cycle = HceTbClock.cycle()
                    for listener in list(self.listeners):
                        listener(b["lo"], b["hi"] - b["lo"], cycle)
                self._burst = None
            await send_b(resp)

        self.aw_channel._transaction_obj = stamped_aw
        self.aw_channel.recv = aw_with_latency
        self.w_channel.recv = w_checked
        self.b_channel.send = b_after_data

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            self._accept_cycles.clear()
            self._burst = None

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

    async def _write(self, address, data):
        fault = self.tb_mem.fault(address, len(data), True)
        if fault:
            if fault == AXI_DECERR and self._burst is not None:
                self._burst["decerr"] = True
            raise HceTbBusError(fault, address)
        self.tb_mem.check_write(address, len(data), f"cycle {HceTbClock.cycle()}")
        await super()._write(address, data)
