"""Latency of a 64-byte SHA-256 job on an idle engine.

Memory answers every burst after a fixed 20 aclk cycles, with no backpressure. The latency runs
from the AXI4-Lite W handshake of the SQ_TAIL doorbell write to the BRESP handshake of the
completion record's write, in aclk cycles; the specification's limit is 320. The job is run
three times on the idle engine and the largest value is reported as
`PERF sha256_64b_latency <value> aclk_cycles limit 320`; above the limit the test fails.
"""

import cocotb
from cocotb.triggers import RisingEdge, ClockCycles

import hce_queue_model as qm
from hce_test_base import HceBaseTest
from hce_tb_clock import HceTbClock

LIMIT = 320
RUNS = 3


class HceLatencyTest(HceBaseTest):
    """Doorbell-to-completion latency of one 64-byte SHA-256 job."""

    max_cycles = 40_000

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

    async def _timeline(self, events):
        """Cycle of every AXI4 manager handshake (AR, first and last R, AW, W, B)."""
        dut = self.env.dut
        sigs = (("AR", dut.m_axi_arvalid_o, dut.m_axi_arready_i),
                ("R", dut.m_axi_rvalid_i, dut.m_axi_rready_o),
                ("AW", dut.m_axi_awvalid_o, dut.m_axi_awready_i),
                ("W", dut.m_axi_wvalid_o, dut.m_axi_wready_i),
                ("B", dut.m_axi_bvalid_i, dut.m_axi_bready_o))
        while True:
            await RisingEdge(dut.aclk_i)
            for name, valid, ready in sigs:
                if int(valid.value) and int(ready.value):
                    if name == "R" and not int(dut.m_axi_rlast_i.value):
                        continue
                    events.append(f"{name}@{HceTbClock.cycle()}")

    async def body(self):
        env = self.env
        drv = env.driver
        env.set_latency(read=(20, 20), write=(20, 20))
        env.set_backpressure(0)
        await self.setup_queues([0])
        ring = drv.rings[0]
        worst = 0
        for run in range(RUNS):
            await ClockCycles(env.clk, 200)
            desc = env.gen.hash_job(qm.MODE_SHA256, 64, src_offset=0, dst_offset=0)
            drv.write_descriptor(0, desc)
            record_burst = []

            def on_write(addr, length, cycle):
                if ring.cq_base <= addr < ring.cq_end and not record_burst:
                    record_burst.append(cycle)
                    record_burst.append(cocotb.start_soon(self._b_handshake()))

            env.wr.listeners.insert(0, on_write)
            w_task = cocotb.start_soon(self._w_handshake())
            events = []
            tl_task = cocotb.start_soon(self._timeline(events))
            await drv.doorbell(0)
            start = await w_task
            await drv.wait_all(max_idle=5_000)
            env.wr.listeners.remove(on_write)
            if not record_burst:
                raise AssertionError("no completion record write seen")
            end = await record_burst[1]
            tl_task.cancel()
            latency = end - start
            worst = max(worst, latency)
            self.report(f"{self.get_type_name()}: run {run}: doorbell W handshake at cycle "
                        f"{start}, completion record last beat at {record_burst[0]}, BRESP at "
                        f"{end}: {latency} aclk cycles; handshakes (R: last beat) "
                        f"{' '.join(events)}")
        self.report(f"PERF sha256_64b_latency {worst} aclk_cycles limit {LIMIT}")
        if worst > LIMIT:
            raise AssertionError(f"64-byte SHA-256 latency {worst} aclk cycles exceeds the "
                                 f"specification's limit of {LIMIT}")
