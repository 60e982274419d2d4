"""eclk reset alone while a job's output is being written: its one ST_ABORTED record.

Programming model ("Reset of one domain alone"): every job in flight in an engine ends with
ST_ABORTED, and every descriptor gets exactly one record. The engine bridge makes the lost
jobs' statuses, the lane whose output is open first (dispatcher microarchitecture, "Engine
bridge"). One SHAKE256 job with 4 KiB of output runs on queue 0; at the AW handshake of
its first output burst (the write DMA sends a burst's AW once the whole burst is in its
buffer, so the output is open: most of it is still to come), erst_ni alone is held low for
12 eclk cycles. The job must end with exactly one record, ST_ABORTED (ST_OK, with the whole output right, only if it had finished), and nothing may be
written outside its buffers; then a clean round of traffic runs without another reset.
"""

from cocotb.triggers import ClockCycles, Event, FallingEdge

import hce_queue_model as qm
from tc_domain_reset import HceDomainResetTest

OUT_BYTES = 4096


class HceEclkResetOutputTest(HceDomainResetTest):
    """erst_ni alone during an open output."""

    domain = "eclk"
    max_cycles = 40_000

    async def body(self):
        env = self.env
        dut = env.dut
        drv = env.driver
        await self.setup_queues(sq_log2=3, cq_log2=3)
        desc = env.gen.hash_job(qm.MODE_SHAKE256, env.rng.randint(0, 300), out_len=OUT_BYTES)
        landed = Event()

        def on_aw(addr, beats, cycle):
            end = addr + beats * env.cfg.axi_data_w // 8
            if addr < desc.dst_addr + OUT_BYTES and end > desc.dst_addr:
                landed.set()

        env.wr.aw_listeners.append(on_aw)
        await drv.submit(0, [desc])
        for st in env.model.queues:
            for exp in st.outstanding.values():
                exp.alt_status = (qm.ST_ABORTED,)
        await landed.wait()
        env.wr.aw_listeners.remove(on_aw)
        dut.erst_ni.value = 0
        await ClockCycles(dut.eclk_i, 12)
        await FallingEdge(dut.eclk_i)
        dut.erst_ni.value = 1
        await drv.wait_all(max_idle=10_000)
        await drv.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {env.cpl_sb.summary()}")
        await self._clean_round("after the eclk reset during an open output")
