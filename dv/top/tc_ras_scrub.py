"""Background scrubbing of the descriptor prefetch buffer at the top level.

RAS unit microarchitecture, "Scrubbing": while SCRUB_CTRL.ENABLE[PREFETCH] is 1 the scrubber
reads every bank word of a slot that holds a landed descriptor, one read per INTERVAL cycles,
in cycles the dispatch read leaves free; a corrected word is written back (SCRUB_STATUS.FIXED),
and its event is a PREFETCH CORR with job_valid = 0; PASS is set when the walk wraps. A
dispatch read that finds the word first logs it with the job's identity instead, so the test
must keep the injected descriptor in the buffer by a rule the specification gives.

The rule used is the fence (queue manager microarchitecture, "Held queues"): a queue whose
SQ_HEAD descriptor has FLAG_FENCE does not request dispatch while a job of its queue is
outstanding. The target queue first gets one long SHA-512 job (8 KiB: 64 blocks of at least
80 rounds each, one round per eclk cycle, so over 5,000 eclk cycles on a core). Once SQ_HEAD
shows it handed on (its landing is then written), the prefetch injector is armed for one bit on
the next write, INTERVAL = 16 and RAS_CTRL.LOG_CORR = 1, and a short fenced SHA-256 job is
submitted: its landing is the buffer's next write, and it waits in the buffer until the long job
completes. No other queue runs meanwhile. (Loading another queue with long jobs does not hold
a descriptor: one queue hands on at most 16 jobs, its job window, and at Datacenter-RoT the
dispatcher and the four cores take all 16 with room left, so another queue's descriptor is
read out as soon as it lands.)

Checked:

* DONE of INJ_PREFETCH, then SCRUB_STATUS.FIXED[PREFETCH] and PASS[PREFETCH] within the bound
  of a pass, while the fenced job is still in the buffer (SQ_HEAD of its queue not past it);
* CNT_PREFETCH counts one CORR and no UNCORR; one log record PREFETCH CORR, job_valid 0, whose
  address names a slot of the target queue (queue x 4 + slot) and bank 0 (the injection flips
  every bank word of the descriptor);
* every job then ends ST_OK with its digest, and CNT_PREFETCH still counts one: the dispatch
  read found the word written back (a word not fixed would count again at its dispatch).
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
import hce_ras_model as rm
from hce_ras_test_base import HceRasTestBase, CTRL_LOG_CORR, LOG_SETTLE_CYCLES
from hce_tb_regs import HceRegs

INTERVAL = 16
ENABLE_PREFETCH = 1 << 0
FIXED_PREFETCH = 1 << 16
PASS_PREFETCH = 1 << 0
LONG_BYTES = 8192
FENCE = 1 << qm.FLAG_FENCE
SLOTS_PER_QUEUE = 4  # the prefetch buffer's descriptors per queue
SLOT_BITS = 12  # error word address: bits 11:0 the bank word, 15:12 the first failing bank


class HceRasScrubTest(HceRasTestBase):
    """An injected single-bit error in a fenced prefetch entry, found and fixed by the
    scrubber."""

    max_cycles = 30_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        await self.start(ring_log2=5)
        await self.clear_all()
        await self.wr("SCRUB_CTRL", 0)
        await self.wr("SCRUB_STATUS", 0xFFFFFFFF)
        await self.wr("RAS_CTRL", CTRL_LOG_CORR)
        target_q = cfg.num_queues - 1
        head0 = await env.csr.qread(target_q, HceRegs.SQ_HEAD)
        long_exp = (await self.submit(target_q, [self.quiet_job(qm.MODE_SHA512, LONG_BYTES)]))[0]
        for _ in range(100):
            if await env.csr.qread(target_q, HceRegs.SQ_HEAD) != head0:
                break
            await ClockCycles(env.clk, 20)
        else:
            self.error("the long job was not handed on")
        name = await self.arm_ram(rm.RAS_SRC_PREFETCH, [env.rng.randrange(cfg.axi_data_w)],
                                  on_read=False)
        exp = (await self.submit(target_q, [env.gen.hash_job(qm.MODE_SHA256, 64,
                                                              flags=FENCE)]))[0]
        if not await self.wait_done(name, max_polls=100, step=20):
            self.error(f"{name}: DONE not set after the landing")
        await self.wr("SCRUB_CTRL", INTERVAL << 16 | ENABLE_PREFETCH)
        # A pass visits each of the buffer's slots once: at most INTERVAL + 2 cycles each.
        words = cfg.num_queues * SLOTS_PER_QUEUE
        bound = words * (INTERVAL + 2) + 200
        status = 0
        for _ in range(bound // 20 + 1):
            status = await self.rd("SCRUB_STATUS")
            if status & FIXED_PREFETCH and status & PASS_PREFETCH:
                break
            await ClockCycles(env.clk, 20)
        self.expect_eq("SCRUB_STATUS (FIXED, PASS of the prefetch buffer)",
                       status & (FIXED_PREFETCH | PASS_PREFETCH), FIXED_PREFETCH | PASS_PREFETCH)
        head = await env.csr.qread(target_q, HceRegs.SQ_HEAD)
        if head != exp.sq_index:
            self.error(f"SQ_HEAD of queue {target_q} is {head} after the scrub, expected "
                       f"{exp.sq_index}: the fenced job left the buffer before the scrub")
        if long_exp.sq_index not in env.model.queues[target_q].outstanding:
            self.error("the long job completed before the scrub: the fence was released")
        self.expect_eq("CNT_PREFETCH after the scrub", await self.rd("CNT_PREFETCH"), 1)
        await ClockCycles(env.clk, LOG_SETTLE_CYCLES)
        log = await self.read_log()
        got = [(r.err.src, r.err.cls, r.err.job_valid) for r, _ in log]
        if got != [(rm.RAS_SRC_PREFETCH, rm.RAS_CLASS_CORR, False)]:
            self.error(f"log {[r.err.describe() for r, _ in log]}, expected one PREFETCH CORR "
                       f"record with job_valid 0")
        else:
            addr = log[0][0].err.addr
            if addr >> SLOT_BITS != 0 or (addr & ((1 << SLOT_BITS) - 1)) // SLOTS_PER_QUEUE \
                    != target_q:
                self.error(f"the scrub record's address 0x{addr:04x} names no slot of queue "
                           f"{target_q} with bank 0")
        await env.driver.wait_all()
        self.expect_eq("CNT_PREFETCH after every dispatch", await self.rd("CNT_PREFETCH"), 1)
        await self.wr("RAS_CTRL", 0)
        await self.wr("SCRUB_CTRL", rm.reg_reset(next(f for n, _, f in rm.RAS_REGS
                                                      if n == "SCRUB_CTRL")))
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}")
