"""Base of the write time-out cases whose AW handshake may come after the burst's last W beat.

AXI4 lets a subordinate take a burst's W beats and wait for both its AW and its last W beat
before it gives BVALID (AMBA AXI and ACE Protocol Specification, section A3.3.1, "Dependencies
between channel handshake signals"), so a write response cannot be late before the later of
the two handshakes. The write time-out is therefore counted from the later of a burst's AW
handshake and its last W handshake, and fires WR_LIMIT to WR_LIMIT + 1 ticks after it without
a B (RAS unit microarchitecture, "Response time-outs"; write DMA microarchitecture,
"hce_wdma_timeout"; register reference, TIMEOUT_CTRL). The cases run one job at a time on a
random queue, with nothing else on the bus, behind the memory front end HceTbAwHold
(hce_tb_aw_hold.py: AWREADY held per burst address range, handshake cycles of every burst).

TIMEOUT_CTRL: PRESCALE 6 (a tick every 64 aclk cycles), WR_LIMIT 4, RD_LIMIT 0 (off): a burst
times out 256 to 320 aclk cycles after its later handshake. The moment of a time-out is the
rise of irq_err_o: IRQ_STATUS.ERR is set in the cycle the time-out event sets RAS_CAUSE.TIMEOUT
(RAS unit microarchitecture, "Interrupt"; RAS_CAUSE_EN.TIMEOUT is 1 from reset), and nothing
else of the round sets it earlier (IRQ_STATUS is cleared at the start of each round).
"""

import hashlib

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

import hce_queue_model as qm
import hce_ras_model as rm
from hce_ras_test_base import LOG_SETTLE_CYCLES, HceRasTestBase
from hce_tb_aw_hold import HceTbAwHold
from hce_tb_clock import HceTbClock
from hce_tb_regs import HceRegs
from hce_test_base import SEED

PRESCALE = 6
WR_LIMIT = 4
TICK_CYCLES = 1 << PRESCALE
TIMEOUT_MIN = WR_LIMIT * TICK_CYCLES
TIMEOUT_MAX = (WR_LIMIT + 1) * TICK_CYCLES
# aclk cycles past WR_LIMIT + 1 ticks from the later handshake to irq_err_o: the write DMA's
# time-out comes at most 2 cycles after (WR_LIMIT + 1) x 2^PRESCALE (write DMA
# microarchitecture, "hce_wdma_timeout", with no other slot due), then the RAS unit's event
# input register, RAS_CAUSE with IRQ_STATUS.ERR (set in the cycle after the event is
# registered) and the irq_err_o register (RAS unit microarchitecture, "Event intake" and
# "Interrupt"; programming guide, "Interrupts").
IRQ_PATH_CYCLES = 5
# An AW held this long after its burst's last W beat is held past any time-out.
AW_LATE_CYCLES = 2 * TIMEOUT_MAX
# A B held this long past its due cycle comes after any time-out.
B_LATE_CYCLES = 3 * TIMEOUT_MAX
# aclk cycles a round waits for its job's record (or for CQ_TAIL past a lost record).
ROUND_WAIT_CYCLES = 20_000
WR_ID_BASE = 0x20
QERR = 0x2C                   # QUEUE[n].QERR: CPL_FAIL [0], CPL_FAIL_CNT [15:8]
CPL_FAIL_IDX = 0x30           # QUEUE[n].CPL_FAIL_IDX: SLOT [15:0], SQ_INDEX [31:16]
_HASHLIB = {qm.MODE_SHA256: "sha256", qm.MODE_SHA3_256: "sha3_256"}


class HceWrTimeoutAwBase(HceRasTestBase):
    """Set-up, one-job rounds, the hashlib output check and the time-out moment."""

    max_cycles = 120_000

    async def setup(self):
        env = self.env
        await self.start()
        await self.clear_all()
        await self.wr("TIMEOUT_CTRL", WR_LIMIT << 8 | PRESCALE << 16)
        # Installed with no write burst in flight: no job has run yet.
        self.front = HceTbAwHold(env.wr, env.clk)
        self.irq_rises = []
        cocotb.start_soon(self._watch_irq())
        self.report(f"{self.get_type_name()} ({env.cfg.name}): HCE_SEED={SEED}; "
                    f"TIMEOUT_CTRL WR_LIMIT {WR_LIMIT} ticks of {TICK_CYCLES} aclk cycles "
                    f"(time-out {TIMEOUT_MIN} to {TIMEOUT_MAX} cycles after the later handshake)")

    async def _watch_irq(self):
        pin = self.env.dut.irq_err_o
        while True:
            await RisingEdge(pin)
            self.irq_rises.append(HceTbClock.cycle())

    async def finish(self):
        env = self.env
        self.env.driver.errors.extend(f"{self.get_type_name()}: memory front end: {e}"
                                      for e in self.front.errors)
        await self.wr("TIMEOUT_CTRL", rm.reg_reset(next(f for n, _, f in rm.RAS_REGS
                                                        if n == "TIMEOUT_CTRL")))
        await env.driver.check_and_clear_irqs()

    # ---- one job ------------------------------------------------------------------------------
    def job(self, mode, out_len=0):
        env = self.env
        desc = env.gen.hash_job(mode, env.rng.randint(0, 300), out_len=out_len)
        msg = env.mem.read(desc.src_addr, desc.src_len)
        if mode in _HASHLIB:
            want = hashlib.new(_HASHLIB[mode], msg).digest()
        else:
            want = hashlib.shake_256(msg).digest(out_len)
        return desc, want

    async def round_start(self, q):
        """Interrupt status, counters, log and cause cleared; the record listener of one
        round. Returns the list that collects the round's records of queue q."""
        await self.clear_all()
        self.irq_rises = []
        records = []
        self.env.driver.record_listeners.append(
            lambda qq, rec, cycle: records.append(rec) if qq == q else None)
        return records

    async def wait_record(self, q, exp, name):
        """Wait for the record of exp; False (and an error) when it does not come."""
        st = self.env.model.queues[q]
        start = HceTbClock.cycle()
        while exp.sq_index in st.outstanding:
            if HceTbClock.cycle() - start > ROUND_WAIT_CYCLES:
                self.error(f"{name}: q={q} no record for {exp.desc.describe()} within "
                           f"{ROUND_WAIT_CYCLES} aclk cycles")
                return False
            await ClockCycles(self.env.clk, 50)
        return True

    async def wait_tail(self, q, count, name):
        """Wait until CQ_TAIL of q has passed `count` records; False (and an error) if not."""
        env = self.env
        size = env.model.queues[q].cq_size
        tail = None
        for _ in range(ROUND_WAIT_CYCLES // 50):
            tail = await env.csr.qread(q, HceRegs.CQ_TAIL)
            if tail == count % size:
                return True
            await ClockCycles(env.clk, 50)
        self.error(f"{name}: q={q} CQ_TAIL {tail} does not reach {count % size}")
        return False

    def check_output(self, name, desc, want):
        got = self.env.mem.read(desc.dst_addr, len(want))
        if got != want:
            self.error(f"{name}: {desc.describe()}: output {got.hex()}, hashlib gives "
                       f"{want.hex()}")

    async def ras_time_offset(self):
        """(lo, hi): an HceTbClock cycle is RAS_TIME plus an offset in [lo, hi] (the read's
        span), for the error log's time stamps."""
        before = HceTbClock.cycle()
        value = await self.rd("RAS_TIME")
        return before - value, HceTbClock.cycle() - value

    async def quar(self):
        return (await self.rd("TIMEOUT_STATUS") >> 8) & 0x1F

    # ---- the time-out moment --------------------------------------------------------------------
    def later_handshake(self, name, start, length):
        """(burst, later of its AW and WLAST handshake cycles) of the last burst into
        [start, start + length), or (None, None) with an error."""
        burst = self.front.burst_of(start, length)
        if burst is None or burst[4] is None:
            self.error(f"{name}: no complete burst into 0x{start:x}..0x{start + length:x} on "
                       f"the bus")
            return None, None
        return burst, max(burst[3], burst[4])

    def check_moment(self, name, later, after_cycle, upper=True):
        """The first rise of irq_err_o after `after_cycle` is the time-out: WR_LIMIT to
        WR_LIMIT + 1 ticks after the later handshake, the interrupt's path allowed past the
        upper bound; with upper False only the lower bound is checked. Returns the delay or
        None."""
        rises = [c for c in self.irq_rises if c >= after_cycle]
        if not rises:
            self.error(f"{name}: irq_err_o never rose: no time-out seen")
            return None
        delay = rises[0] - later
        lo = TIMEOUT_MIN
        hi = TIMEOUT_MAX + IRQ_PATH_CYCLES
        if delay < lo or (upper and delay > hi):
            window = f"{lo} to {hi}" if upper else f"at least {lo}"
            self.error(f"{name}: time-out (irq_err_o rise at aclk cycle {rises[0]}) {delay} "
                       f"cycles after the burst's later handshake (cycle {later}), expected "
                       f"{WR_LIMIT} to {WR_LIMIT + 1} ticks: {window} cycles with the "
                       f"interrupt path")
        return delay

    async def check_no_timeout(self, name, q):
        """No RAS time-out event: AXI_CNT, RAS_CAUSE, the error log, WR_QUAR, irq_err_o and
        the queue's halt state."""
        await ClockCycles(self.env.clk, LOG_SETTLE_CYCLES)
        axi = await self.rd("AXI_CNT")
        if axi != 0:
            self.error(f"{name}: AXI_CNT 0x{axi:08x}: {axi >> 16} time-outs and "
                       f"{axi & 0xFFFF} bus errors counted, expected none")
        cause = await self.rd("RAS_CAUSE")
        bad = rm.CAUSE["TIMEOUT"] | rm.CAUSE["AXI_STUCK"] | rm.CAUSE["CPL_FAIL"]
        if cause & bad:
            self.error(f"{name}: RAS_CAUSE 0x{cause:03x}: TIMEOUT, AXI_STUCK or CPL_FAIL set")
        log = await self.read_log()
        if log:
            self.error(f"{name}: error log {[r.err.describe() for r, _ in log]}, expected "
                       f"empty")
        self.expect_eq(f"{name}: TIMEOUT_STATUS.WR_QUAR", await self.quar(), 0)
        if self.irq_rises:
            self.error(f"{name}: irq_err_o rose at aclk cycles {self.irq_rises}")
        qstatus = await self.env.csr.qread(q, HceRegs.QSTATUS)
        if qstatus & HceRegs.QSTATUS_HALTED:
            self.error(f"{name}: q={q} halted (QSTATUS 0x{qstatus:08x})")

    def wr_timeout_expected(self, exp):
        exp.status = qm.ST_WR_TIMEOUT
        exp.out_bytes = 0
        exp.output = b""
        exp.irq = True

    def check_detail(self, name, q, rec, awid):
        want = rm.ErrWord(rm.RAS_SRC_AXI_WR, rm.RAS_CLASS_TIMEOUT, 0, q, True, awid).pack()
        self.expect_eq(f"{name}: detail of {rec.describe()}", rec.detail, want)
        if not WR_ID_BASE <= awid < WR_ID_BASE + self.env.cfg.wr_outstanding:
            self.error(f"{name}: the held burst's AWID 0x{awid:x} is not a write slot's")
