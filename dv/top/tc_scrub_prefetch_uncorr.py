"""A double-bit error in an idle prefetch buffer entry, found by the scrubber and then by the
descriptor's dispatch read.

RAS unit microarchitecture ("Scrubbing", Result): an uncorrectable word found by a scrubber is
reported as an UNCORR event with job_valid 0, left as it is, and sets RAS_CAUSE.SCRUB_UNCORR;
its next user finds it again and ends with its status. Programming model ("Descriptor
checks", check 1): a descriptor whose prefetch word is uncorrectable ends ST_ECC_DESC, no field
used (tag and opcode 0 in its record), with a log record naming its queue and sq_index.

As tc_ras_scrub, the target descriptor is held in the buffer by its fence (queue manager
microarchitecture, "Held queues"): the last queue gets one long SHA-512 job (8 KiB, over 5,000
eclk cycles on a core), then, once SQ_HEAD shows it handed on, the target, a short job with
FLAG_FENCE, whose landing is the buffer's next write and which waits there until the long job
completes. The fence flag is a flop of its own, not in the SECDED word, so the injected error
does not release it. The prefetch injector is armed for two flipped bits on that landing with
every walk off. Then the prefetch walk runs (INTERVAL 16) until CNT_PREFETCH counts an UNCORR,
and is switched off at once. Checked:

* before the dispatch: INJ_PREFETCH DONE, CNT_PREFETCH k >= 1 UNCORR and no CORR, no FIXED,
  RAS_CAUSE.SCRUB_UNCORR, k log records PREFETCH UNCORR with job_valid 0, and the target
  still in the buffer (SQ_HEAD of its queue not past it);
* after it: the target ends ST_ECC_DESC with tag and opcode 0 and out_bytes 0, CNT_PREFETCH
  counts k + 1 UNCORR, one more log record PREFETCH UNCORR with job_valid 1 naming the target's
  queue and sq_index, and every other job ends ST_OK with its digest.
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
import hce_ras_model as rm
from hce_ras_test_base import LOG_SETTLE_CYCLES, HceRasTestBase
from hce_tb_regs import HceRegs

INTERVAL = 16
ENABLE_PREFETCH = 1 << 0
FIXED_PREFETCH = 1 << 16
LONG_BYTES = 8192
FENCE = 1 << qm.FLAG_FENCE
CNT_UNCORR_LSB = 16


class HceScrubPrefetchUncorrTest(HceRasTestBase):
    """The scrubber reports a double-bit error and leaves it for the descriptor's reader."""

    max_cycles = 30_000

    def _log_view(self, log):
        return [(r.err.src, r.err.cls, r.err.job_valid, r.err.queue if r.err.job_valid else 0,
                 r.sq_index if r.err.job_valid else 0) for r, _ in log]

    async def body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        await self.start(ring_log2=5)
        await self.clear_all()
        await self.wr("SCRUB_CTRL", INTERVAL << 16)
        await self.wr("SCRUB_STATUS", 0xF000F)
        # The long job first, handed on (landed and read out) before the injection is armed.
        target_q = cfg.num_queues - 1
        head0 = await env.csr.qread(target_q, HceRegs.SQ_HEAD)
        await self.submit(target_q, [self.quiet_job(qm.MODE_SHA512, LONG_BYTES)])
        for _ in range(100):
            if await env.csr.qread(target_q, HceRegs.SQ_HEAD) != head0:
                break
            await ClockCycles(env.clk, 20)
        else:
            self.error("the long job was not handed on")
        bit0 = rng.randrange(cfg.axi_data_w)
        bit1 = (bit0 + rng.randrange(1, cfg.axi_data_w)) % cfg.axi_data_w
        name = await self.arm_ram(rm.RAS_SRC_PREFETCH, [bit0, bit1], on_read=False)
        exp = (await self.submit(target_q, [env.gen.hash_job(qm.MODE_SHA256, 64,
                                                              flags=FENCE)]))[0]
        # Check 1: no field of the descriptor is used.
        env.mem.revoke_write(("dst", target_q, exp.sq_index))
        exp.status = qm.ST_ECC_DESC
        exp.tag = 0
        exp.opcode = 0
        exp.out_bytes = 0
        exp.output = b""
        exp.write_range = None
        exp.irq = True
        if not await self.wait_done(name, max_polls=100, step=20):
            self.error(f"{name}: DONE not set after the landing")
        await self.wr("SCRUB_CTRL", INTERVAL << 16 | ENABLE_PREFETCH)
        # A pass visits each of the buffer's words once, at most INTERVAL + 2 cycles each.
        bound = cfg.num_queues * 4 * (INTERVAL + 2) + 200
        cnt = 0
        for _ in range(bound // 10 + 1):
            cnt = await self.rd("CNT_PREFETCH")
            if cnt >> CNT_UNCORR_LSB:
                break
            await ClockCycles(env.clk, 10)
        await self.wr("SCRUB_CTRL", INTERVAL << 16)
        cnt = await self.rd("CNT_PREFETCH")
        found = cnt >> CNT_UNCORR_LSB
        if not found or cnt & 0xFFFF:
            self.error(f"CNT_PREFETCH 0x{cnt:08x} after the walk: expected at least one UNCORR "
                       f"and no CORR")
        head = await env.csr.qread(target_q, HceRegs.SQ_HEAD)
        if head != exp.sq_index:
            self.error(f"SQ_HEAD of queue {target_q} is {head} after the walk, expected "
                       f"{exp.sq_index}: the target left the buffer before the walk")
        status = await self.rd("SCRUB_STATUS")
        if status & FIXED_PREFETCH:
            self.error(f"SCRUB_STATUS 0x{status:08x}: FIXED set for an uncorrectable word")
        cause = await self.rd("RAS_CAUSE")
        if not cause & rm.CAUSE["SCRUB_UNCORR"]:
            self.error(f"RAS_CAUSE 0x{cause:03x}: SCRUB_UNCORR not set")
        await ClockCycles(env.clk, LOG_SETTLE_CYCLES)
        got = self._log_view(await self.read_log())
        want = [(rm.RAS_SRC_PREFETCH, rm.RAS_CLASS_UNCORR, False, 0, 0)] * found
        if got != want:
            self.error(f"log after the walk {got}, expected {found} PREFETCH UNCORR records "
                       f"with job_valid 0")
        await env.driver.wait_all()
        cnt = await self.rd("CNT_PREFETCH")
        self.expect_eq("CNT_PREFETCH after the dispatch", cnt, (found + 1) << CNT_UNCORR_LSB)
        await ClockCycles(env.clk, LOG_SETTLE_CYCLES)
        got = self._log_view(await self.read_log())
        want = [(rm.RAS_SRC_PREFETCH, rm.RAS_CLASS_UNCORR, True, target_q, exp.sq_index)]
        if got != want:
            self.error(f"log after the dispatch {got}, expected one PREFETCH UNCORR record "
                       f"naming q{target_q} sq_index {exp.sq_index}")
        await self.wr("SCRUB_CTRL", rm.reg_reset(next(f for n, _, f in rm.RAS_REGS
                                                      if n == "SCRUB_CTRL")))
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): scrubber found the word {found} "
                    f"time(s) before the dispatch; {env.cpl_sb.summary()}")
