"""Write bursts whose W is taken at once and whose AW is taken only after the write time-out.

The memory front end (HceTbAwHold) takes the W beats of the chosen bursts as they come and
holds AWREADY low for each of them until AW_LATE_CYCLES (640, twice the longest time-out)
after its last W handshake; then the AW is taken and OKAY comes within 10 cycles of it. The
write time-out counts from the later of the two handshakes (AMBA AXI and ACE Protocol
Specification, section A3.3.1: a subordinate may wait for both before BVALID; RAS unit
microarchitecture, "Response time-outs"), here the AW, so no burst times out. Three rounds,
each one job on a random queue with nothing else on the bus:

* output: a SHA-256 job, every burst of its digest held;
* xof: a SHAKE256 job of 200 to 400 output bytes, every output burst held (several bursts,
  the write DMA's W running up to two bursts ahead of their AWs);
* record: a SHA3-256 job, the write (Secure-boot: both writes) of its completion record held.

Each round expects the job's record with ST_OK and detail 0, its output equal to hashlib's,
and no RAS time-out event: AXI_CNT 0, RAS_CAUSE without TIMEOUT, AXI_STUCK and CPL_FAIL, an
empty error log, TIMEOUT_STATUS.WR_QUAR 0, irq_err_o low, the queue not halted. The round
fails unless every held burst's AW handshake came more than the longest time-out after its
last W handshake, so it cannot pass without the case it is for. A record write that fails
instead is reported and accounted as the programming guide's failed completion record, so
that the later rounds still run.
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
from hce_tb_clock import HceTbClock
from hce_tb_regs import HceRegs
from tc_wr_timeout_aw_base import (AW_LATE_CYCLES, IRQ_PATH_CYCLES, ROUND_WAIT_CYCLES,
                                   TIMEOUT_MAX, HceWrTimeoutAwBase)

ROUNDS = (("output", qm.MODE_SHA256), ("xof", qm.MODE_SHAKE256), ("record", qm.MODE_SHA3_256))


class HceWrTimeoutAwLateTest(HceWrTimeoutAwBase):
    """AW taken after the time-out, W long before it: no time-out."""

    max_cycles = 60_000

    async def _wait_or_lost(self, q, exp, name):
        """Wait for exp's record; a halt of the queue meanwhile is a failed record write
        (reported, then accounted and the queue restarted)."""
        env = self.env
        st = env.model.queues[q]
        start = HceTbClock.cycle()
        while exp.sq_index in st.outstanding:
            qstatus = await env.csr.qread(q, HceRegs.QSTATUS)
            if qstatus & HceRegs.QSTATUS_HALTED:
                self.error(f"{name}: q={q} halted with LAST_ERR "
                           f"{qm.STATUS_NAMES.get(qstatus >> 8 & 0xFF, hex(qstatus >> 8))}: "
                           f"the record write of {exp.desc.describe()} failed")
                if await self.wait_tail(q, st.cq_written + 1, name):
                    env.model.record_lost(q, exp.sq_index, qm.ST_WR_TIMEOUT)
                    env.driver.skip_record(q)
                    self.record_lost()
                await env.csr.qwrite(q, HceRegs.QCTRL, HceRegs.qctrl_value(True, False)
                                     | HceRegs.QCTRL_RESTART)
                return
            if HceTbClock.cycle() - start > ROUND_WAIT_CYCLES:
                self.error(f"{name}: q={q} no record for {exp.desc.describe()}")
                return
            await ClockCycles(env.clk, 100)

    async def _round(self, kind, mode):
        env = self.env
        model = env.model
        q = env.rng.randrange(env.cfg.num_queues)
        name = f"aw_late_{kind}"
        records = await self.round_start(q)
        out_len = env.rng.randint(200, 400) if mode == qm.MODE_SHAKE256 else 0
        desc, want = self.job(mode, out_len)
        if kind == "record":
            start, length = model.cq_slot_addr(q, model.queues[q].cq_written), qm.CPL_BYTES
        else:
            start, length = desc.dst_addr, len(want)
        first_held = len(self.front.held)
        self.front.hold(start, length, AW_LATE_CYCLES)
        exp = (await self.submit(q, [desc]))[0]
        await self._wait_or_lost(q, exp, name)
        self.front.clear()
        held = self.front.held[first_held:]
        bursts = self.front.bursts()
        lags = []
        for n, addr, wlast, _ in held:
            lag = bursts[n][3] - wlast
            lags.append(lag)
            if lag <= TIMEOUT_MAX + IRQ_PATH_CYCLES:
                self.error(f"{name}: AW addr=0x{addr:x} taken {lag} cycles after its last W "
                           f"beat: not past the time-out of {TIMEOUT_MAX} cycles")
        if not held:
            self.error(f"{name}: no AW into 0x{start:x}..0x{start + length:x} was held after "
                       f"its W: the case did not happen")
        mine = [r for r in records if r.sq_index == exp.sq_index]
        if len(mine) == 1:
            rec = mine[0]
            if rec.status != qm.ST_OK or rec.detail != 0 or rec.out_bytes != len(want):
                self.error(f"{name}: {rec.describe()}, expected ST_OK, out_bytes {len(want)}, "
                           f"detail 0 (AW taken {lags} cycles after WLAST)")
            self.check_output(name, desc, want)
        elif kind != "record" or mine:
            self.error(f"{name}: {len(mine)} records for {desc.describe()}")
        await self.check_no_timeout(name, q)
        await env.driver.check_and_clear_irqs()
        self.report(f"{name}: q={q} {qm.MODE_NAMES[mode]} {len(want)} output bytes: "
                    f"{len(held)} burst(s) held, AW taken {lags} aclk cycles after their "
                    f"last W beat")
        self.case_done(name)

    async def body(self):
        env = self.env
        await self.setup()
        for kind, mode in ROUNDS:
            await self._round(kind, mode)
        await self.finish()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {len(ROUNDS)} rounds; "
                    f"{env.cpl_sb.summary()}")
