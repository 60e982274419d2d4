"""Interrupt coalescing per completion queue: the bounds of the CSR periphery specification.

From the CSR periphery specification ("Interrupt coalescing", "Planned registers"), with the
queue manager's interrupt rule (the output irq_cq[q] is a flop of IRQ_STATUS.CQ[q] AND
IRQ_ENABLE.CQ[q], one aclk cycle behind IRQ_STATUS). The test watches the pin and the AXI4
write-response channel; each job runs alone, so the last write response before a record's
interrupt is that record's. The bounds count from the record's write response as the queue
manager sees it, the completion writer's report that the record is written, which follows
the B handshake by 1 cycle (write DMA microarchitecture, "Latency and throughput": B
handshake to done 1, wr_done to the completion writer's done 0). A pin rise is compared with
the specification's bounds plus that cycle and the one cycle of the output flop:

* Out of reset (COUNT 1, TIMEOUT 0) every record with FLAG_IRQ sets the bit within 2 cycles
  of its write response; a record without FLAG_IRQ sets nothing.
* COUNT = C, TIMEOUT 0: the first C - 1 FLAG_IRQ records (with records without FLAG_IRQ in
  between, which do not count) set nothing; the C-th sets it within 2 cycles of its response.
* TIMEOUT = T with a larger COUNT: a pending record sets it no earlier than T ticks and no
  later than (T + 1) ticks + 2 cycles after its write response (tick 2^PRESCALE cycles); a
  second record does not restart the timer of the first.
* A record with a status other than ST_OK (a descriptor with a reserved mode) sets it at once
  while a FLAG_IRQ record is pending, and the set clears the pending count: C - 1 more
  FLAG_IRQ records set nothing, the C-th sets it.
C, T and PRESCALE are drawn from the seed. The records themselves are checked by the
completion scoreboard (coalescing never delays them).
"""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

import hce_queue_model as qm
from hce_tb_clock import HceTbClock
from hce_test_base import HceBaseTest
from hce_tb_regs import HceRegs as R

COAL_CTRL = 0x02C
IRQ_COAL = 0x34
STATUS_SLACK = 2       # cycles from the write response to IRQ_STATUS (specification)
PIN_DELAY = 1          # IRQ_STATUS to irq_cq[q] (queue manager specification, "Interrupts")
REPORT_DELAY = 1       # B handshake to the completion writer's report (write DMA, "Latency")
BAD_MODE = 6           # a mode_e value no engine implements: ST_BAD_MODE


class _IrqWatch:
    """Per aclk cycle: the last write-response handshake and every rise of irq_cq_o."""

    def __init__(self, env):
        self.env = env
        self.last_b = None
        self.rises = []           # (queue, cycle, cycle of the last write response before)

    async def run(self):
        dut = self.env.dut
        prev = 0
        while True:
            await RisingEdge(self.env.clk)
            cyc = HceTbClock.cycle()
            irq = int(dut.irq_cq_o.value)
            for q in range(len(dut.irq_cq_o)):
                if irq >> q & 1 and not prev >> q & 1:
                    self.rises.append((q, cyc, self.last_b))
            prev = irq
            if int(dut.m_axi_bvalid_i.value) and int(dut.m_axi_bready_o.value):
                self.last_b = cyc


class HceCsrCoalTest(HceBaseTest):
    """Count, time-out and error rules of interrupt coalescing on queue 0."""

    max_cycles = 26_000

    def _error(self, text):
        self.env.driver.errors.append(f"{self.get_type_name()}: {text}")

    async def _job(self, irq=True, bad=False):
        """One job on queue 0, alone; returns the rises of irq_cq[0] since its submission."""
        env = self.env
        flags = 1 << qm.FLAG_IRQ if irq else 0
        desc = env.gen.hash_job(qm.MODE_SHA256, env.rng.randint(0, 200), flags=flags)
        if bad:
            desc.mode = BAD_MODE
        first = len(self.watch.rises)
        await env.driver.submit(0, [desc])
        await env.driver.wait_all(max_idle=20_000)
        return [r for r in self.watch.rises[first:] if r[0] == 0]

    async def _clear(self):
        await self.env.csr.write(R.IRQ_STATUS, 0x1FF)
        await ClockCycles(self.env.clk, 4)

    def _immediate(self, what, rises):
        """Exactly one rise, within the count bound of the last write response."""
        if len(rises) != 1:
            self._error(f"{what}: {len(rises)} rises of irq_cq[0], expected 1")
            return
        _, cyc, last_b = rises[0]
        delay = cyc - last_b
        self.delays.append(delay)
        bound = REPORT_DELAY + STATUS_SLACK + PIN_DELAY
        if not 0 < delay <= bound:
            self._error(f"{what}: irq_cq[0] rose {delay} cycles after the B handshake, "
                        f"bound {bound}")

    def _none(self, what, rises):
        if rises:
            self._error(f"{what}: irq_cq[0] rose at cycle {rises[0][1]}, expected no interrupt")

    async def _count_phase(self, count, tag):
        """count - 1 FLAG_IRQ records (each followed by one without) set nothing; the next
        sets IRQ_STATUS.CQ[0]."""
        for i in range(count - 1):
            self._none(f"{tag}: FLAG_IRQ record {i + 1} of COUNT {count}", await self._job())
            self._none(f"{tag}: record without FLAG_IRQ", await self._job(irq=False))
        self._immediate(f"{tag}: FLAG_IRQ record {count} of COUNT {count}", await self._job())
        await self._clear()

    async def _wait_rise(self, first, cycles):
        for _ in range(cycles // 16 + 1):
            if any(r[0] == 0 for r in self.watch.rises[first:]):
                break
            await ClockCycles(self.env.clk, 16)
        return [r for r in self.watch.rises[first:] if r[0] == 0]

    async def body(self):
        env = self.env
        csr = env.csr
        rng = env.rng
        self.delays = []
        self.watch = _IrqWatch(env)
        cocotb.start_soon(self.watch.run())
        env.set_backpressure(0)
        await self.setup_queues([0])
        q0 = R.q(0, 0)
        # Reset behaviour.
        if await csr.read(q0 + IRQ_COAL) != 0x1 or await csr.read(COAL_CTRL) != 0x8:
            self._error("IRQ_COAL or COAL_CTRL out of reset differ from 0x1 and 0x8")
        self._immediate("COUNT 1: FLAG_IRQ record", await self._job())
        await self._clear()
        self._none("COUNT 1: record without FLAG_IRQ", await self._job(irq=False))
        # COUNT = C, no time-out.
        count = rng.randint(2, 5)
        await csr.write(q0 + IRQ_COAL, count)
        await self._count_phase(count, "count")
        # COUNT 0 means every record, as COUNT 1.
        await csr.write(q0 + IRQ_COAL, 0)
        self._immediate("COUNT 0: FLAG_IRQ record", await self._job())
        await self._clear()
        # Time-out: COUNT above what arrives, TIMEOUT T ticks of 2^PRESCALE cycles. Round 1:
        # one record, T and PRESCALE from the seed. Round 2: a second record one job later
        # (fewer cycles than a tick of 128) must not restart the timer of the first.
        rounds = [(rng.randint(0, 5), rng.randint(1, 12), False),
                  (7, rng.randint(8, 12), True)]
        for rnd, (prescale, timeout, second) in enumerate(rounds):
            tick = 1 << prescale
            await csr.write(COAL_CTRL, prescale)
            await csr.write(q0 + IRQ_COAL, (timeout << 16) | 0x40)
            lo = REPORT_DELAY + timeout * tick
            hi = REPORT_DELAY + (timeout + 1) * tick + STATUS_SLACK + PIN_DELAY
            first = len(self.watch.rises)
            await self._job()
            start_b = self.watch.last_b
            if second:
                await self._job()
            rises = await self._wait_rise(first, hi + 64)
            what = f"TIMEOUT {timeout}, PRESCALE {prescale}, round {rnd + 1}"
            if len(rises) != 1:
                self._error(f"{what}: {len(rises)} rises of irq_cq[0], expected 1")
            else:
                delay = rises[0][1] - start_b
                self.delays.append(delay)
                if not lo <= delay <= hi:
                    self._error(f"{what}: irq_cq[0] rose {delay} cycles after the first "
                                f"record's B handshake, bounds {lo} to {hi}")
            await self._clear()
        await csr.write(COAL_CTRL, 0x8)
        # Errors are never coalesced, and their set clears the pending count.
        await csr.write(q0 + IRQ_COAL, count)
        self._none("pending FLAG_IRQ record before the error", await self._job())
        self._immediate("record with ST_BAD_MODE", await self._job(irq=False, bad=True))
        status = await csr.read(R.IRQ_STATUS)
        if not status & R.IRQ_ERR:
            self._error(f"IRQ_STATUS 0x{status:03x} after an error record: ERR not set")
        await self._clear()
        await self._count_phase(count, "after the error")
        self.report(f"{self.get_type_name()} ({env.cfg.name}): COUNT {count}, (PRESCALE, "
                    f"TIMEOUT) {[r[:2] for r in rounds]}; B handshake to irq_cq delays "
                    f"{sorted(set(self.delays))} cycles")
