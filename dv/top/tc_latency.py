"""Latency of a 64-byte SHA-256 job on an idle engine with the specification's 20-cycle memory.

The 20-cycle memory (doc/architecture.rst, "Cycle budgets"): the first R beat of every read
burst is handed over 20 aclk cycles after the burst's AR handshake, the B response of every
write burst 20 aclk cycles after the handshake of its last W beat, and nothing else stalls
(ARREADY, RREADY-side data, AWREADY, WREADY and B are never held back; beats of a burst follow
back to back). The test builds that memory from the read model's fixed latency and, for the
write side, a B response held until 20 cycles after the last W beat; every handshake of the run
is recorded and each burst's timing is checked against the definition, so a memory model that
drifts from it fails the test instead of changing the figure.

The latency runs from the AXI4-Lite W handshake of the SQ_TAIL doorbell write to the BRESP
handshake of the completion record's write, in aclk cycles; every pipeline stage of the design
is inside that span. The job is run three times on the idle engine and the largest value is
reported as `PERF sha256_64b_latency <value> aclk_cycles limit 320`; above the specification's
limit the test fails.
"""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

import hce_queue_model as qm
from hce_tb_axi_write import B_PIPE_CYCLES
from hce_tb_clock import HceTbClock
from hce_test_base import HceBaseTest

LIMIT = 320
RUNS = 3
MEMORY_CYCLES = 20   # the specification's memory latency, read and write


class HceLatencyTest(HceBaseTest):
    """Doorbell-to-completion latency of one 64-byte SHA-256 job."""

    max_cycles = 20_000

    async def _w_handshake(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.aclk_i)
            if int(dut.s_axil_wvalid_i.value) and int(dut.s_axil_wready_o.value):
                return HceTbClock.cycle()

    async def _b_handshake(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.aclk_i)
            if int(dut.m_axi_bvalid_i.value) and int(dut.m_axi_bready_o.value):
                return HceTbClock.cycle()

    async def _timeline(self, events, timing):
        """Every AXI4 manager handshake (AR, last R, AW, last W, B), checked per burst against
        the 20-cycle memory: first R beat at its AR (same ID, in AR order per ID) + 20, B at
        the last W beat of its burst (write bursts are served in AW order) + 20."""
        dut = self.env.dut
        ar_cycles = {}
        in_burst = set()
        while True:
            await RisingEdge(dut.aclk_i)
            now = HceTbClock.cycle()
            if int(dut.m_axi_arvalid_o.value) and int(dut.m_axi_arready_i.value):
                events.append(f"AR@{now}")
                ar_cycles.setdefault(int(dut.m_axi_arid_o.value), []).append(now)
            if int(dut.m_axi_rvalid_i.value) and int(dut.m_axi_rready_o.value):
                rid = int(dut.m_axi_rid_i.value)
                if rid not in in_burst:
                    queue = ar_cycles.get(rid, [])
                    if not queue or now - queue.pop(0) != MEMORY_CYCLES:
                        timing.append(f"first R beat of ID {rid} at {now} is not "
                                      f"{MEMORY_CYCLES} cycles after its AR")
                    in_burst.add(rid)
                if int(dut.m_axi_rlast_i.value):
                    events.append(f"R@{now}")
                    in_burst.discard(rid)
            if int(dut.m_axi_awvalid_o.value) and int(dut.m_axi_awready_i.value):
                events.append(f"AW@{now}")
            if int(dut.m_axi_wvalid_o.value) and int(dut.m_axi_wready_i.value) and \
                    int(dut.m_axi_wlast_o.value):
                events.append(f"W@{now}")
                self._last_w.append(now)
            if int(dut.m_axi_bvalid_i.value) and int(dut.m_axi_bready_o.value):
                events.append(f"B@{now}")
                n = self._b_seen
                self._b_seen += 1
                if n >= len(self._last_w) or now - self._last_w[n] != MEMORY_CYCLES:
                    timing.append(f"B at {now} is not {MEMORY_CYCLES} cycles after its last W")

    def _hold_b_after_last_w(self):
        """Write side of the 20-cycle memory: B handed over 20 cycles after the last W beat.
        The write model takes AW at once (latency 0) and serves bursts in order, one at a time;
        the B of the n-th burst is held here until B_PIPE_CYCLES before the cycle it is due
        (the model's B pipeline), counted from the n-th last W beat the timeline saw."""
        wr = self.env.wr
        send_b = wr.b_channel.send
        clock = self.env.clk
        last_w = self._last_w
        sent = [0]

        async def b_at_memory_latency(resp):
            n = sent[0]
            sent[0] += 1
            while len(last_w) <= n:
                await RisingEdge(clock)
            wait = last_w[n] + MEMORY_CYCLES - B_PIPE_CYCLES - HceTbClock.cycle()
            if wait > 0:
                await ClockCycles(clock, wait)
            await send_b(resp)

        wr.b_channel.send = b_at_memory_latency

    async def _doorbell_to_record(self, desc, max_idle=5_000):
        """Write desc into queue 0's ring, ring the doorbell and wait for its record: returns the
        cycles of the doorbell's W handshake, of the record's first write and of its BRESP."""
        env = self.env
        drv = env.driver
        ring = drv.rings[0]
        drv.write_descriptor(0, desc)
        record_burst = []

        def on_write(addr, length, cycle):
            if ring.cq_base <= addr < ring.cq_end and not record_burst:
                record_burst.append(cycle)
                record_burst.append(cocotb.start_soon(self._b_handshake()))

        env.wr.listeners.insert(0, on_write)
        w_task = cocotb.start_soon(self._w_handshake())
        await drv.doorbell(0)
        start = await w_task
        await drv.wait_all(max_idle=max_idle)
        env.wr.listeners.remove(on_write)
        if not record_burst:
            raise AssertionError("no completion record write seen")
        end = await record_burst[1]
        return start, record_burst[0], end

    async def body(self):
        env = self.env
        self._last_w = []     # cycle of every last W beat, in burst order
        self._b_seen = 0
        env.set_latency(read=(MEMORY_CYCLES, MEMORY_CYCLES), write=(0, 0))
        env.set_backpressure(0)
        self._hold_b_after_last_w()
        await self.setup_queues([0])
        worst = 0
        for run in range(RUNS):
            await ClockCycles(env.clk, 200)
            desc = env.gen.hash_job(qm.MODE_SHA256, 64, src_offset=0, dst_offset=0)
            events = []
            timing = []
            tl_task = cocotb.start_soon(self._timeline(events, timing))
            start, record_last, end = await self._doorbell_to_record(desc)
            await ClockCycles(env.clk, 2)
            tl_task.cancel()
            if timing:
                raise AssertionError(f"run {run}: the memory is not the 20-cycle memory: "
                                     f"{'; '.join(timing)}")
            latency = end - start
            worst = max(worst, latency)
            self.report(f"{self.get_type_name()}: run {run}: doorbell W handshake at cycle "
                        f"{start}, completion record last beat at {record_last}, BRESP at "
                        f"{end}: {latency} aclk cycles; handshakes (R, W: last beat) "
                        f"{' '.join(events)}")
        self.report(f"PERF sha256_64b_latency {worst} aclk_cycles limit {LIMIT}")
        if worst > LIMIT:
            raise AssertionError(f"64-byte SHA-256 latency {worst} aclk cycles exceeds the "
                                 f"specification's limit of {LIMIT}")
