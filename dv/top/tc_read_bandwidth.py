"""Read bandwidth of four concurrent 4 KiB SHAKE256 jobs with 100-cycle memory.

Memory answers every burst 100 aclk cycles after its address handshake (reads and writes), with
no backpressure. One 4 KiB SHAKE256 job is queued on each of four queues and the four doorbells
are rung together. The measure is the fraction of aclk cycles with an R handshake (RVALID and
RREADY), from the first to the last R beat of the message data; the specification's limit is
75 %. The line `PERF shake256_4x4k_read_valid <percent> percent limit 75` is printed; below the
limit the test fails. The fraction of cycles with RVALID alone is printed for information.
"""

import cocotb
from cocotb.triggers import RisingEdge

import hce_queue_model as qm
from hce_test_base import HceBaseTest
from hce_tb_clock import HceTbClock

LIMIT_PERCENT = 75
JOBS = 4
MSG_BYTES = 4096
LATENCY = 100


class HceReadBandwidthTest(HceBaseTest):
    """Read-data-valid fraction on aclk cycles."""

    max_cycles = 20_000

    async def _monitor(self, stats):
        dut = self.env.dut
        beats = self.env.rd.beat_addrs
        while True:
            await RisingEdge(dut.aclk_i)
            valid = int(dut.m_axi_rvalid_i.value)
            if not valid:
                continue
            now = HceTbClock.cycle()
            stats["valid"].append(now)
            if int(dut.m_axi_rready_o.value):
                addr = beats.popleft() if beats else None
                stats["beats"].append((now, addr))

    async def body(self):
        env = self.env
        cfg = env.cfg
        drv = env.driver
        env.set_latency(read=(LATENCY, LATENCY), write=(LATENCY, LATENCY))
        env.set_backpressure(0)
        queues = [q % cfg.num_queues for q in range(JOBS)]
        await self.setup_queues(sorted(set(queues)))
        descs = []
        for q in queues:
            desc = env.gen.hash_job(qm.MODE_SHAKE256, MSG_BYTES, src_offset=0, dst_offset=0)
            drv.write_descriptor(q, desc)
            descs.append(desc)
        ranges = [(d.src_addr & ~(env.rd.byte_lanes - 1), d.src_addr + d.src_len)
                  for d in descs]
        stats = {"valid": [], "beats": []}
        env.rd.beat_addrs.clear()
        env.rd.log_beats = True
        mon = cocotb.start_soon(self._monitor(stats))
        start = HceTbClock.cycle()
        for q in sorted(set(queues)):
            await drv.doorbell(q)
        await drv.wait_all(max_idle=20_000)
        mon.cancel()
        env.rd.log_beats = False
        data = [t for t, a in stats["beats"]
                if a is not None and any(lo <= a < hi for lo, hi in ranges)]
        if not data:
            raise AssertionError("no R beat of the message data was seen")
        first, last = data[0], data[-1]
        cycles = last - first + 1
        beats = sum(1 for t, _ in stats["beats"] if first <= t <= last)
        valid = sum(1 for t in stats["valid"] if first <= t <= last)
        percent = 100.0 * beats / cycles
        self.report(f"{self.get_type_name()}: {len(data)} message beats, window cycles "
                    f"{first}..{last} ({cycles}), {beats} R handshakes, RVALID on {valid} "
                    f"cycles ({100.0 * valid / cycles:.1f} %), doorbells at {start}, "
                    f"{env.cpl_sb.summary()}")
        self.report(f"PERF shake256_4x4k_read_valid {percent:.1f} percent limit {LIMIT_PERCENT}")
        if percent < LIMIT_PERCENT:
            raise AssertionError(f"read data valid on {percent:.1f} % of aclk cycles with four "
                                 f"4 KiB SHAKE256 jobs and {LATENCY}-cycle memory, below the "
                                 f"specification's limit of {LIMIT_PERCENT} %")
