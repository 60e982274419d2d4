"""Interrupt coalescing per completion queue: the count and time-out bounds.

CSR periphery specification ("Interrupt coalescing"). On a random queue q, with every job
flagged FLAG_IRQ and run one at a time, the testbench timestamps every AXI write response
(the record's is the last of each job) and every rise of irq_cq_o[q] (IRQ_STATUS.CQ[q] AND
IRQ_ENABLE, one output register later: the bounds below allow that one cycle).
1. COUNT = C (2 to 6), TIMEOUT = 0: records 1 to C - 1 leave the interrupt low; the C-th sets
   it within 2 + 1 aclk cycles of its write response. Repeated after a W1C clear.
2. COUNT = 8, TIMEOUT = T (2 to 5) ticks, COAL_CTRL.PRESCALE = 4 (16-cycle ticks): one record
   sets it no earlier than (T - 1) ticks and no later than (T + 1) ticks + 2 + 1 cycles after
   its write response.
3. COUNT = 8, TIMEOUT = 0: a record with an error status (ST_BAD_MODE) sets it within 2 + 1
   cycles (errors are never coalesced).
4. COUNT = 0 and 1 (every record): each record sets it within 2 + 1 cycles.
"""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

import hce_queue_model as qm
from hce_tb_clock import HceTbClock
from hce_tb_regs import HceRegs
import tc_indep_base as ib
from tc_indep_base import HceIndepBase

_PIN = 1    # irq_cq_o is registered after IRQ_STATUS


class HceIndepCoalTest(HceIndepBase):
    """Coalescing by count and time-out, errors not coalesced."""

    max_cycles = 400_000

    async def body(self):
        env = self.env
        rng = env.rng
        self.start()
        self.q = rng.randrange(env.cfg.num_queues)
        await self.setup_queues(queues=[self.q], sq_log2=4, cq_log2=4)
        self.b_cycles = []
        self.rises = []
        mon = cocotb.start_soon(self._monitor())
        for _ in range(2):
            await self._count_case(rng.randint(2, 6))
        for _ in range(2):
            await self._timeout_case(rng.randint(2, 5))
        await self._error_case()
        for count in (0, 1):
            await self._count_case(count)
        mon.cancel()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): queue {self.q}: "
                    f"{env.cpl_sb.summary()}")

    async def _monitor(self):
        dut = self.env.dut
        prev = 0
        while True:
            await RisingEdge(self.env.clk)
            if int(dut.m_axi_bvalid_i.value) and int(dut.m_axi_bready_o.value):
                self.b_cycles.append(HceTbClock.cycle())
            pin = int(dut.irq_cq_o.value) >> self.q & 1
            if pin and not prev:
                self.rises.append(HceTbClock.cycle())
            prev = pin

    async def _clear(self):
        await self.env.csr.write(HceRegs.IRQ_STATUS, 0x1FF)
        for st in self.env.model.queues:
            st.irq_pending = False
        self.env.driver.err_seen = False
        await ClockCycles(self.env.clk, 4)

    async def _one(self, mode=qm.MODE_SHA256):
        """Run one FLAG_IRQ job; returns the cycle of the last write response before its
        record was seen."""
        env = self.env
        desc = env.gen.hash_job(mode, env.rng.randint(0, 200), flags=1 << qm.FLAG_IRQ)
        await env.driver.submit(self.q, [desc])
        await env.driver.wait_all()
        return self.b_cycles[-1]

    async def _set(self, count, timeout):
        await self.raw_write(HceRegs.q(self.q, ib.IRQ_COAL), (count & 0xFF) | (timeout << 16))

    async def _count_case(self, count):
        await self._set(count, 0)
        await self._clear()
        need = max(count, 1)
        for n in range(1, need + 1):
            self.rises = []
            b = await self._one()
            await ClockCycles(self.env.clk, 20)
            if n < need and self.rises:
                self.error(f"COUNT {count}: interrupt after record {n}")
            if n == need:
                if not self.rises or self.rises[0] - b > 2 + _PIN:
                    self.error(f"COUNT {count}: record {n} (write response at {b}) raised the "
                               f"interrupt at {self.rises}, bound {2 + _PIN} cycles")
        await self._clear()

    async def _timeout_case(self, ticks):
        tick = 1 << 4
        await self.raw_write(ib.COAL_CTRL, 4)
        await self._set(8, ticks)
        await self._clear()
        self.rises = []
        b = await self._one()
        await ClockCycles(self.env.clk, (ticks + 2) * tick)
        lo, hi = (ticks - 1) * tick, (ticks + 1) * tick + 2 + _PIN
        if not self.rises or not lo <= self.rises[0] - b <= hi:
            self.error(f"TIMEOUT {ticks} ticks of {tick}: write response at {b}, interrupt "
                       f"at {self.rises}, allowed {lo} to {hi} cycles after it")
        await self._clear()

    async def _error_case(self):
        await self._set(8, 0)
        await self._clear()
        self.rises = []
        b = await self._one(mode=0x07)
        await ClockCycles(self.env.clk, 20)
        if not self.rises or self.rises[0] - b > 2 + _PIN:
            self.error(f"error record (write response at {b}) raised the interrupt at "
                       f"{self.rises}; errors are never coalesced")
        await self._clear()
