"""Base of the top-level RAS tests: the RAS registers by name, the error log, the injection
registers, waiting for an injection, the job ledger and the case count behind the PERF lines.

Register offsets and fields come from the RAS reference model's register table (written from
the RAS unit microarchitecture, "Registers"), never from the design. The ledger counts the
descriptors every RAS test submitted and the completion records it saw (a record lost to a
failed record write counts as seen once CQ_TAIL has passed it, as the programming model's
accounting says); `ras_jobs_lost` is their difference over every RAS test of the simulation.
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
import hce_ras_model as rm
from hce_tb_regs import HceRegs
from hce_test_base import HceBaseTest

REG = {name: offset for name, offset, _ in rm.RAS_REGS}
INJ_ARM = 1 << 0
INJ_ON_READ = 1 << 1
INJ_DOUBLE = 1 << 2
INJ_DONE = 1 << 3
INJ_BIT0_LSB = 8
INJ_BIT1_LSB = 16
PAR_GROUP_LSB = 4
PAR_KIND_LSB = 8
PAR_BIT_LSB = 10
PAR_WORD0_LSB = 16
PAR_WORD1_LSB = 24
LOG_VALID = 1 << 8
LOG_HEAD_UNCORR = 1 << 9
LOG_OVERFLOW = 1 << 10
ERR_WORD_RESERVED = 3 << 22    # error word bits 23:22 (RAS unit, "Error word and record")
CTRL_LOG_CORR = 1 << 0
CTRL_CNT_CLEAR = 1 << 1
CTRL_LOG_CLEAR = 1 << 2
# A log record may arrive up to 40 aclk cycles after the completion record of its job
# (RAS unit microarchitecture, "Event crossings"); the tests wait longer than that.
LOG_SETTLE_CYCLES = 200


class HceRasTestBase(HceBaseTest):
    """RAS register access, log reading, injection arming and the shared ledger."""

    # Shared by every RAS test of one simulation (one group): the PERF lines' figures.
    submitted = 0
    seen = 0
    cases_run = 0
    cases = []

    # ---- registers --------------------------------------------------------------------------
    async def rd(self, name):
        return await self.env.csr.read(REG[name])

    async def wr(self, name, value):
        await self.env.csr.write(REG[name], value)

    def error(self, text):
        self.env.driver.errors.append(f"{self.get_type_name()}: {text}")

    def expect_eq(self, what, got, exp):
        if got != exp:
            self.error(f"{what}: 0x{got:08x}, expected 0x{exp:08x}")

    async def counters(self):
        """Every counter register by name."""
        names = [n for n in REG if n.startswith("CNT_")] + ["PAR_CNT", "AXI_CNT"]
        return {n: await self.rd(n) for n in names}

    async def read_log(self):
        """Pop every record of the error log: [(LogRecord, head_uncorr)]."""
        out = []
        for _ in range(8 * rm.RAS_LOG_DEPTH):
            status = await self.rd("ERRLOG_STATUS")
            if not status & LOG_VALID:
                if status & 0x3F:
                    # A record is on its way into the head register (three cycles).
                    await ClockCycles(self.env.clk, 4)
                    continue
                break
            words = [await self.rd(f"ERRLOG_HEAD{i}") for i in range(3)]
            uncorr = bool(status & LOG_HEAD_UNCORR)
            if uncorr:
                # A record read with an uncorrectable error is not the record written (its
                # flipped bits may be the error word's reserved bits 23:22, which LogRecord
                # requires to be 0); the tests check only HEAD_UNCORR of such a record.
                words[0] &= ~ERR_WORD_RESERVED
            out.append((rm.LogRecord.from_words(*words), uncorr))
            await self.wr("ERRLOG_POP", 1)
        return out

    async def clear_all(self):
        """IRQ_STATUS checked against the records and cleared; counters, log and cause
        cleared."""
        await self.env.driver.check_and_clear_irqs()
        await self.wr("RAS_CTRL", CTRL_CNT_CLEAR | CTRL_LOG_CLEAR)
        await self.wr("RAS_CAUSE", rm.CAUSE_ALL)

    # ---- injection --------------------------------------------------------------------------
    async def arm_ram(self, src, positions, on_read):
        """Arm INJ_<src> to flip the codeword bits `positions` (one or two)."""
        name = "INJ_" + rm.SRC_NAMES[src]
        await self.wr(name, INJ_DONE)
        value = INJ_ARM | (INJ_ON_READ if on_read else 0) | positions[0] << INJ_BIT0_LSB
        if len(positions) > 1:
            value |= INJ_DOUBLE | positions[1] << INJ_BIT1_LSB
        await self.wr(name, value)
        got = await self.rd(name)
        self.expect_eq(f"{name} after arming", got, value)
        return name

    async def arm_parity(self, core, group, kind, word0, bit=0, word1=0):
        name = f"INJ_PAR[{core}]"
        await self.wr(name, INJ_DONE)
        value = (INJ_ARM | group << PAR_GROUP_LSB | kind << PAR_KIND_LSB | bit << PAR_BIT_LSB
                 | word0 << PAR_WORD0_LSB | word1 << PAR_WORD1_LSB)
        await self.wr(name, value)
        self.expect_eq(f"{name} after arming", await self.rd(name), value)
        return name

    async def wait_done(self, name, max_polls=400, step=50):
        """Wait for DONE of an injection register; True when it was applied."""
        for _ in range(max_polls):
            value = await self.rd(name)
            if value & INJ_DONE:
                if value & INJ_ARM:
                    self.error(f"{name} 0x{value:08x}: DONE with ARM still set")
                return True
            await ClockCycles(self.env.clk, step)
        return False

    async def disarm(self, name):
        await self.wr(name, 0)
        await self.wr(name, INJ_DONE)

    async def start(self, ring_log2=4):
        """Ledger listener, memory latency of up to 10 cycles, every queue set up."""
        self.listen()
        self.env.set_latency(read=(0, 10), write=(0, 10))
        await self.setup_queues(sq_log2=ring_log2, cq_log2=ring_log2)

    # ---- ledger -----------------------------------------------------------------------------
    def listen(self):
        """Count the records of this test's descriptors."""
        def on_record(q, rec, cycle):
            HceRasTestBase.seen += 1
        self.env.driver.record_listeners.append(on_record)

    async def submit(self, q, descs):
        exps = await self.env.driver.submit(q, descs)
        HceRasTestBase.submitted += len(exps)
        return exps

    async def traffic_all(self, n=2, max_len=600):
        """n random hash jobs of up to max_len bytes on every queue."""
        env = self.env
        for q in range(env.cfg.num_queues):
            await self.submit(q, [env.gen.random_hash_job(qm.HASH_MODES, max_len=max_len)
                                  for _ in range(n)])

    def record_lost(self):
        """A record lost to a failed record write, reported by CQ_TAIL."""
        HceRasTestBase.seen += 1

    async def restart_after_lost_record(self, q, last_err, name, max_polls=200):
        """A failed record write halts its queue whatever HALT_ON_ERR says, with LAST_ERR the
        record-write code (programming guide, "Failed completion record"): wait for HALTED,
        check LAST_ERR, and RESTART the queue (enabled, continue policy as set up)."""
        csr = self.env.csr
        qstatus = 0
        for _ in range(max_polls):
            qstatus = await csr.qread(q, HceRegs.QSTATUS)
            if qstatus & HceRegs.QSTATUS_HALTED:
                break
            await ClockCycles(self.env.clk, 50)
        if not qstatus & HceRegs.QSTATUS_HALTED:
            self.error(f"{name}: q={q} not halted after a failed record write "
                       f"(QSTATUS 0x{qstatus:08x})")
            return
        got = (qstatus >> HceRegs.QSTATUS_ERR_LSB) & 0xFF
        if got != last_err:
            self.error(f"{name}: q={q} QSTATUS.LAST_ERR 0x{got:02x} after a failed record "
                       f"write, expected 0x{last_err:02x}")
        await csr.qwrite(q, HceRegs.QCTRL, HceRegs.qctrl_value(True, False) |
                         HceRegs.QCTRL_RESTART)

    def case_done(self, name):
        HceRasTestBase.cases_run += 1
        HceRasTestBase.cases.append(name)

    def code_width(self, src):
        """Codeword bits of a SECDED RAM as built (data bits, then check bits): the write
        buffer holds a bus beat and its strobes (write DMA microarchitecture), so its width
        follows the bus."""
        cfg = self.env.cfg
        data = {rm.RAS_SRC_PREFETCH: cfg.axi_data_w, rm.RAS_SRC_RDBUF: cfg.axi_data_w + 2,
                rm.RAS_SRC_WRBUF: cfg.axi_data_w + cfg.axi_data_w // 8,
                rm.RAS_SRC_ERRLOG: rm.RAS_LOG_DATA_W}[src]
        return data + rm.secded_check_bits(data)

    def quiet_job(self, mode=qm.MODE_SHA3_256, length=None):
        env = self.env
        return env.gen.hash_job(mode, env.rng.randint(1, 300) if length is None else length)
