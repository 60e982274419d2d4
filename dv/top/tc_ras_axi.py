"""AXI SLVERR and DECERR in every bus phase, as the RAS unit reports them: descriptor read,
data read, output write and completion-record write, each with both responses.

Each case runs one job on its queue (the memory model answers the chosen range with the error
response; the queue model predicts the status), with random traffic on the other queues. The
acceptance (RAS unit microarchitecture, "Error sources" and "Error word and record"):

* the job's record has the phase's status and the detail {source, class, queue, job_valid,
  address} that the RAS model gives (RAS unit microarchitecture, "Job identity"): the address
  is 0 for a descriptor read, the failing burst's AXI ID for a data read (the RID of the beats
  the memory answered with the error) and for a write (0x20 + slot); a failed record write
  leaves the ring as the programming model says (CQ_TAIL passes the lost record) and halts the
  queue with LAST_ERR ST_CPL_SLVERR or ST_CPL_DECERR, which RESTART resumes;
* one log record, the model's: the phase's source (AXI_DESC, AXI_RD, AXI_WR, AXI_CPL), the
  class, the job's queue and sq_index, and the burst's AXI ID (the completion slot for a record
  write); AXI_CNT counts one response; RAS_CAUSE.AXI (and CPL_FAIL for a record write) is set;
  every other job ends ST_OK.
"""

import cocotb
from cocotb.triggers import ClockCycles

import hce_queue_model as qm
import hce_ras_model as rm
from hce_ras_test_base import HceRasTestBase, LOG_SETTLE_CYCLES
from hce_tb_memory import AXI_DECERR, AXI_SLVERR
from hce_tb_regs import HceRegs

WR_ID_BASE = 0x20  # write DMA microarchitecture: AWID = 0x20 + slot
PHASES = (("desc", rm.RAS_SRC_AXI_DESC), ("rd", rm.RAS_SRC_AXI_RD), ("wr", rm.RAS_SRC_AXI_WR),
          ("cpl", rm.RAS_SRC_AXI_CPL))


class HceRasAxiTest(HceRasTestBase):
    """Error responses of each bus phase: status, detail, log, counter and cause."""

    max_cycles = 34_000

    async def _wait_tail(self, q, count):
        env = self.env
        size = env.model.queues[q].cq_size
        for _ in range(400):
            if await env.csr.qread(q, HceRegs.CQ_TAIL) == count % size:
                return True
            await ClockCycles(env.clk, 50)
        return False

    async def _case(self, phase, src, resp, q):
        env = self.env
        model = env.model
        name = f"axi_{phase}_{'decerr' if resp == AXI_DECERR else 'slverr'}"
        cls = rm.RAS_CLASS_DECERR if resp == AXI_DECERR else rm.RAS_CLASS_SLVERR
        await self.clear_all()
        records = []
        env.driver.record_listeners.append(lambda qq, rec, cyc: records.append((qq, rec)))
        desc = self.quiet_job(qm.MODE_SHA256, env.rng.randint(16, 600))
        st = model.queues[q]
        if phase == "desc":
            env.mem.add_fault(model.sq_slot_addr(q, st.sq_tail), qm.DESC_BYTES, resp, False)
        elif phase == "rd":
            env.mem.add_fault(desc.src_addr + env.rng.randrange(desc.src_len), 1, resp, False)
        elif phase == "wr":
            env.mem.add_fault(desc.dst_addr, 1, resp, True)
        else:
            env.mem.add_fault(model.cq_slot_addr(q, st.cq_written), qm.CPL_BYTES, resp, True)
        written = st.cq_written
        env.rd.error_beats.clear()
        exp = (await self.submit(q, [desc]))[0]
        others = {qq: [env.gen.random_hash_job(qm.HASH_MODES, max_len=800) for _ in range(2)]
                  for qq in range(env.cfg.num_queues) if qq != q}
        tasks = [cocotb.start_soon(self.submit(qq, d)) for qq, d in others.items()]
        for task in tasks:
            await task
        if phase == "cpl":
            if not await self._wait_tail(q, written + 1):
                self.error(f"{name}: q={q} CQ_TAIL does not pass the failed record")
            status = qm.ST_WR_DECERR if resp == AXI_DECERR else qm.ST_WR_SLVERR
            model.record_lost(q, exp.sq_index, status)
            env.driver.skip_record(q)
            self.record_lost()
            await self.restart_after_lost_record(
                q, qm.ST_CPL_DECERR if resp == AXI_DECERR else qm.ST_CPL_SLVERR, name)
        await env.driver.wait_all()
        env.mem.clear_faults()
        await ClockCycles(env.clk, LOG_SETTLE_CYCLES)
        mine = [r for qq, r in records if qq == q and r.sq_index == exp.sq_index]
        bad = [(qq, r.sq_index) for qq, r in records if r.status != qm.ST_OK and
               not (qq == q and r.sq_index == exp.sq_index)]
        if bad:
            self.error(f"{name}: other jobs failed: {bad}")
        # The failing burst's AXI ID as the bus carried it: the RID of the read beats that the
        # memory answered with the error; for a write, the detail's AWID, checked to be a
        # write slot's (the write memory does not note its IDs).
        rd_ids = sorted({rid for rid, _, _ in env.rd.error_beats})
        if phase in ("desc", "rd") and len(rd_ids) != 1:
            self.error(f"{name}: read error beats of AXI IDs {rd_ids}, expected one burst's")
        axi_id = rd_ids[0] if phase in ("desc", "rd") and rd_ids else 0
        if phase != "cpl" and len(mine) != 1:
            self.error(f"{name}: {len(mine)} records for the job")
        elif phase == "wr":
            got = rm.ErrWord.unpack(mine[0].detail) if mine[0].detail >> 22 & 3 == 0 else None
            axi_id = got.addr if got is not None else 0
            if not WR_ID_BASE <= axi_id < WR_ID_BASE + env.cfg.wr_outstanding:
                self.error(f"{name}: detail AXI ID 0x{axi_id:x} is not a write slot's")
        ras = rm.HceRasModel(env.cfg)
        ras.axi_error(src, cls, (q, exp.sq_index), axi_id=axi_id,
                      cpl_slot=written % st.cq_size)
        if phase != "cpl" and len(mine) == 1:
            rec = mine[0]
            status, _ = ras.expected_error(q, exp.sq_index)
            want = ras.expected_detail(q, exp.sq_index, status)
            self.expect_eq(f"{name}: detail of {rec.describe()}", rec.detail, want)
        ras.drain_log()
        want_log = [(r.err, r.sq_index) for r, _ in ras.log.records]
        log = await self.read_log()
        got = [(r.err, r.sq_index) for r, _ in log]
        if got != want_log:
            self.error(f"{name}: log {[(e.describe(), i) for e, i in got]}, expected "
                       f"{[(e.describe(), i) for e, i in want_log]}")
        axi = await self.rd("AXI_CNT")
        self.expect_eq(f"{name}: AXI_CNT", axi, 1)
        cause = await self.rd("RAS_CAUSE")
        want_cause = rm.CAUSE["AXI"] | (rm.CAUSE["CPL_FAIL"] if phase == "cpl" else 0)
        if cause & want_cause != want_cause:
            self.error(f"{name}: RAS_CAUSE 0x{cause:03x}, expected bits 0x{want_cause:03x}")
        self.case_done(name)

    async def body(self):
        env = self.env
        cfg = env.cfg
        await self.start()
        n = 0
        for phase, src in PHASES:
            for resp in (AXI_SLVERR, AXI_DECERR):
                await self._case(phase, src, resp, n % cfg.num_queues)
                n += 1
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {n} cases; {env.cpl_sb.summary()}")
