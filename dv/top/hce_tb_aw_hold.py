"""AW front end of the write memory: AWREADY held for chosen bursts, and every burst's handshakes.

HceTbAxiWrite (an AxiRamWrite subclass) takes AW and W independently. HceTbAwHold sits between
its AW sink and the AWREADY port: the sink still decides when it wants an address (its queue
and pause generator), and the port gets that AND the front end's gate. The gate is decided at
each falling aclk edge from the address presented in that cycle, so an AW that is to be held
never sees AWREADY high, even when it follows another AW's handshake back to back:

* hold(start, length, cycles): every AW whose burst writes into [start, start + length) gets
  AWREADY low until `cycles` aclk cycles after its own last W handshake (W bursts follow AW
  order, AMBA AXI and ACE Protocol Specification, section A3.3.1 and "Write data", so the n-th
  WLAST handshake is the n-th AW's); the W beats are taken as they come meanwhile. A burst whose
  W does not complete within W_WAIT_MAX cycles of its AWVALID is let go, and the front end
  records an error: the case it is for (W complete, address not taken) did not happen.
* bursts(): every burst since the front end was installed, in AW order, as (AW address,
  beats, AWID, AW handshake cycle, WLAST handshake cycle or None), each an HceTbClock cycle
  as the write model stamps its handshakes.

It is installed while no write burst is in flight (before the first job), so that the n-th
AW and the n-th WLAST handshake after it belong to one burst.
"""

import cocotb
from cocotb.triggers import Event, FallingEdge

from hce_tb_clock import HceTbClock
from hce_tb_gated_ready import HceTbGatedReady

# aclk cycles an AW is held waiting for its burst's W to complete before the front end gives up.
W_WAIT_MAX = 4000


class HceTbAwHold:
    """AWREADY gate per burst address range, and the AW and WLAST handshake cycles."""

    def __init__(self, wr, clk):
        self.wr = wr
        self.clk = clk
        self.errors = []
        self.holds = []           # (start, end, cycles after WLAST)
        self.held = []            # (burst number, address, WLAST cycle, cycle first held)
        self._aw = []             # (address, beats, AWID, AW handshake cycle) in AW order
        self._wlast = []          # WLAST handshake cycles in W order
        self._seen = {}           # burst number -> cycle its AWVALID was first held
        self._armed = Event()
        channel = wr.aw_channel
        self._bus = channel.bus
        self._ready = HceTbGatedReady(channel.ready)
        channel.ready = self._ready
        # Each sink samples its bus once per handshake, in the cycle of the handshake.
        sample_aw = self._bus.sample
        sample_w = wr.w_channel.bus.sample

        def on_aw(obj, sample=sample_aw):
            sample(obj)
            self._aw.append((int(obj.awaddr), int(obj.awlen) + 1, int(obj.awid),
                             HceTbClock.cycle()))

        def on_w(obj, sample=sample_w):
            sample(obj)
            if int(obj.wlast):
                self._wlast.append(HceTbClock.cycle())

        self._bus.sample = on_aw
        wr.w_channel.bus.sample = on_w
        self._lanes = wr.byte_lanes
        cocotb.start_soon(self._run())

    # ---- set-up ------------------------------------------------------------------------------
    def hold(self, start, length, cycles):
        self.holds.append((start, start + length, cycles))
        self._armed.set()

    def clear(self):
        self.holds = []

    # ---- what happened -----------------------------------------------------------------------
    def bursts(self):
        """[(AW address, beats, AWID, AW handshake cycle, WLAST handshake cycle or None)] in
        AW order."""
        return [(addr, beats, awid, aw, self._wlast[n] if n < len(self._wlast) else None)
                for n, (addr, beats, awid, aw) in enumerate(self._aw)]

    def burst_of(self, start, length):
        """The last burst that wrote into [start, start + length), or None."""
        found = None
        for burst in self.bursts():
            if self._overlaps(burst[0], burst[1], start, start + length):
                found = burst
        return found

    def _overlaps(self, addr, beats, start, end):
        hi = (addr & ~(self._lanes - 1)) + beats * self._lanes
        return addr < end and start < hi

    # ---- the gate ----------------------------------------------------------------------------
    def _hold_of(self, addr, beats):
        """Cycles after WLAST of the hold that covers this burst, or None."""
        found = None
        for start, end, cycles in self.holds:
            if self._overlaps(addr, beats, start, end):
                found = cycles if found is None else max(found, cycles)
        return found

    async def _run(self):
        """At each falling edge: AWREADY open unless the presented AW is one to hold whose
        release cycle has not come."""
        edge = FallingEdge(self.clk)
        while True:
            if not self.holds:
                self._ready.gate(True)
                self._armed.clear()
                await self._armed.wait()
            await edge
            self._ready.gate(self._open_now())

    def _open_now(self):
        bus = self._bus
        if not int(bus.awvalid.value):
            return True
        addr = int(bus.awaddr.value)
        beats = int(bus.awlen.value) + 1
        cycles = self._hold_of(addr, beats)
        if cycles is None:
            return True
        n = len(self._aw)
        now = HceTbClock.cycle()
        first = self._seen.setdefault(n, now)
        if n < len(self._wlast):
            if now >= self._wlast[n] + cycles:
                if not self.held or self.held[-1][0] != n:
                    self.held.append((n, addr, self._wlast[n], first))
                return True
            return False
        if now - first > W_WAIT_MAX:
            self.errors.append(f"AW addr=0x{addr:x} held {W_WAIT_MAX} aclk cycles from cycle "
                               f"{first} without its burst's last W beat: the write DMA did not "
                               f"complete the burst's W before its AW handshake")
            self.holds = [h for h in self.holds
                          if not self._overlaps(addr, beats, h[0], h[1])]
            return True
        return False
