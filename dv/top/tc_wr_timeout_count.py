"""Write response time-outs, one after another and several at once, counted.

Programming model ("Response time-outs", "Error statuses") and the RAS unit
microarchitecture ("Response time-outs", "Counters", "Error log"). TIMEOUT_CTRL is set to
WR_LIMIT = 8 ticks of 2^4 aclk cycles (128 to 144 cycles) with the read time-out off. Each
round holds the B response of the first output burst of HELD[config] OP_HASH jobs, each on a
random queue, for 3,000 cycles, while random jobs run on every queue. The test knows which
writes it held, so it expects:

* each held job ends ST_WR_TIMEOUT with out_bytes 0 and the detail {AXI_WR, TIMEOUT, its
  queue, job_valid, the burst's AXI ID}, the ID one of the write DMA's (0x20 + slot);
* one error log record AXI_WR TIMEOUT per held job, with that AXI ID (the job it names, as the
  error word's job_valid field requires: HceWrTimeoutLogTest, tc_wr_timeout_log.py);
* AXI_CNT's time-out count (bits 31:16) rises by the number held and its error count (bits
  15:0) does not move; RAS_CAUSE.TIMEOUT is set and AXI_STUCK is not (no more write bursts
  are quarantined at once than the programming model's 7, 1 at Secure-boot);
* TIMEOUT_STATUS.WR_QUAR counts the held bursts while their responses are out and reads 0
  after them;
* every other job ends as the queue model predicts (ST_OK with its digest).
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
import hce_ras_model as rm
from hce_ras_test_base import LOG_SETTLE_CYCLES, HceRasTestBase

WR_LIMIT = 8
PRESCALE = 4
LATE_CYCLES = 3000
WR_ID_BASE = 0x20
ROUNDS = 4
_MODES = (qm.MODE_SHA256, qm.MODE_SHA512, qm.MODE_SHA3_256, qm.MODE_SHAKE256)


class HceWrTimeoutCountTest(HceRasTestBase):
    """Late write responses: status, detail, log, AXI_CNT, quarantine, traffic around them."""

    max_cycles = 600_000

    def check_log(self, name, log, wants):
        """One AXI_WR TIMEOUT record per held job with the AXI ID of its detail (the job
        identity in the log: HceWrTimeoutLogTest). wants: (detail, sq_index) per held job."""
        got = sorted((r.err.src, r.err.cls, r.err.addr) for r, _ in log)
        want = sorted((w >> 27, (w >> 24) & 7, w & 0xFFFF) for w, _ in wants)
        if got != want:
            self.error(f"{name}: log {[r.err.describe() for r, _ in log]}, expected one AXI_WR "
                       f"TIMEOUT record per held job with its AXI ID, words "
                       f"{[hex(w) for w, _ in wants]}")

    async def _quar(self):
        return (await self.rd("TIMEOUT_STATUS") >> 8) & 0x1F

    def _held_per_round(self, rnd):
        # At most one quarantined write burst at Secure-boot, 7 at Datacenter-RoT
        # (programming model, "Response time-outs").
        if self.env.cfg.num_cores == 1:
            return 1
        return (1, 3, 2, 5)[rnd % 4]

    async def _round(self, rnd, total):
        env = self.env
        rng = env.rng
        name = f"round {rnd}"
        records = []

        def on_record(q, rec, cycle):
            records.append((q, rec))

        env.driver.record_listeners.append(on_record)
        held = []
        for _ in range(self._held_per_round(rnd)):
            q = rng.randrange(env.cfg.num_queues)
            desc = env.gen.hash_job(rng.choice(_MODES), rng.randint(0, 400))
            # The burst of the output's first byte only: the job's other bursts (if any) get
            # their responses, and one burst per job is quarantined.
            env.wr.hold_responses(desc.dst_addr, 1, LATE_CYCLES)
            exp = (await self.submit(q, [desc]))[0]
            exp.status = qm.ST_WR_TIMEOUT
            exp.out_bytes = 0
            exp.output = b""
            exp.irq = True
            held.append((q, exp))
        await self.traffic_all(n=2, max_len=800)
        for q, exp in held:
            while exp.sq_index in env.model.queues[q].outstanding:
                await ClockCycles(env.clk, 50)
        quar = await self._quar()
        if quar != len(held):
            self.error(f"{name}: TIMEOUT_STATUS.WR_QUAR {quar} while {len(held)} late responses "
                       f"are out")
        await env.driver.wait_all()
        await ClockCycles(env.clk, LATE_CYCLES)
        env.wr.clear_holds()
        env.driver.record_listeners.remove(on_record)
        self.expect_eq(f"{name}: WR_QUAR after the late responses", await self._quar(), 0)
        wants = []
        for q, exp in held:
            mine = [r for qq, r in records if qq == q and r.sq_index == exp.sq_index]
            if len(mine) != 1:
                self.error(f"{name}: q={q} sq_index={exp.sq_index}: {len(mine)} records")
                continue
            rec = mine[0]
            ids = [rm.ErrWord(rm.RAS_SRC_AXI_WR, rm.RAS_CLASS_TIMEOUT, 0, q, True,
                              WR_ID_BASE + slot).pack()
                   for slot in range(env.cfg.wr_outstanding)]
            if rec.detail not in ids:
                self.error(f"{name}: {rec.describe()}: detail is not AXI_WR TIMEOUT of queue "
                           f"{q} with a write slot's AXI ID")
            wants.append((rec.detail, exp.sq_index))
        await ClockCycles(env.clk, LOG_SETTLE_CYCLES)
        log = await self.read_log()
        self.check_log(name, log, wants)
        axi = await self.rd("AXI_CNT")
        if axi != total << 16:
            self.error(f"{name}: AXI_CNT 0x{axi:08x}, expected {total} time-outs and no bus "
                       f"error (0x{total << 16:08x})")
        cause = await self.rd("RAS_CAUSE")
        if not cause & rm.CAUSE["TIMEOUT"] or cause & rm.CAUSE["AXI_STUCK"]:
            self.error(f"{name}: RAS_CAUSE 0x{cause:03x}: expected TIMEOUT and not AXI_STUCK")
        await env.driver.check_and_clear_irqs()
        await self.wr("RAS_CAUSE", rm.CAUSE_ALL)
        self.case_done(f"wr_timeout_round_{rnd}")

    async def body(self):
        env = self.env
        await self.start()
        await self.clear_all()
        await self.wr("TIMEOUT_CTRL", WR_LIMIT << 8 | PRESCALE << 16)
        total = 0
        for rnd in range(ROUNDS):
            total += self._held_per_round(rnd)
            await self._round(rnd, total)
        await self.wr("TIMEOUT_CTRL", rm.reg_reset(next(f for n, _, f in rm.RAS_REGS
                                                        if n == "TIMEOUT_CTRL")))
        await self.traffic_all(n=3, max_len=2000)
        await env.driver.wait_all()
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {total} write time-outs in "
                    f"{ROUNDS} rounds; {env.cpl_sb.summary()}")
