"""Base of the tests of CTRL.ABORT of a session part while its restore or its commit runs.

Context store microarchitecture ("Restore", "Commit") and programming model ("What a failed
part does to the slot"): an OP_UPDATE aborted before its commit ends ST_ABORTED and leaves the
slot as it was, so the session goes on as if the part had not been submitted; a commit that
has started is not stopped by an abort: the part takes effect and ends with its own status
(ST_OK). The point is taken from the engine's request to the context store (hce_top's
ctx_req_valid, ctx_req_ready and ctx_req.op of each core), not from a delay. `point` names
the one a subclass tests (each in a simulation of its own, so that a hang of one does not hide
the other):

* restore: CTRL.ABORT is written 0 to 8 aclk cycles after the handshake of the part's
  CTX_OP_RESTORE request; the part absorbs 512 bytes or more, so it cannot have reached its
  commit: ST_ABORTED;
* commit: CTRL.ABORT is written at the handshake of the part's CTX_OP_COMMIT request: ST_OK.

Each round opens a session (SHA-256, SHA-512, SHA3-256 or SHAKE128) on a random slot with an
OP_INIT, runs the timed OP_UPDATE alone, then one more OP_UPDATE and an OP_FINAL; the output
must equal the one-shot result (hashlib) over the parts that took effect, the aborted part's
bytes left out. The queue model's slot is put back to its state before the aborted part.
"""

import copy

import cocotb
from cocotb.triggers import ClockCycles, Event, RisingEdge

import hce_queue_model as qm
from hce_tb_regs import HceRegs
from tc_ctx_base import HceCtxTestBase

CTX_OP_RESTORE = 0
CTX_OP_COMMIT = 1
CTX_OP_W = 3               # ctx_op_e, the top bits of ctx_req_t
MODES = (qm.MODE_SHA256, qm.MODE_SHA512, qm.MODE_SHA3_256, qm.MODE_SHAKE128)
ROUNDS = 4
# A part of at most 2,000 bytes ends within a few thousand cycles: a hang shows in 15,000.
SHORT_IDLE = 15_000


class HceCtxAbortPartTest(HceCtxTestBase):
    """Abort during a part's restore (no effect) or during its commit (the part takes effect)."""

    max_cycles = 400_000
    point = None

    async def _watch(self, op, seen):
        """Set `seen` at the handshake of a context store request with opcode `op`."""
        dut = self.env.dut
        cores = self.env.cfg.num_cores
        while True:
            await RisingEdge(dut.eclk_i)
            valid = int(dut.ctx_req_valid.value) & int(dut.ctx_req_ready.value)
            if not valid:
                continue
            req = dut.ctx_req.value
            width = len(req) // cores
            word = int(req)
            for c in range(cores):
                elem = (word >> (c * width)) & ((1 << width) - 1)
                if valid >> c & 1 and elem >> (width - CTX_OP_W) == op:
                    seen.set()
                    return

    async def _round(self, rnd):
        point = self.point
        env = self.env
        rng = env.rng
        drv = env.driver
        gen = env.gen
        mode = MODES[rnd % len(MODES)]
        ses = self.new_session(rng.randrange(env.cfg.num_ctx), 0, mode)
        ses.part(gen, qm.OP_INIT, rng.randbytes(rng.randint(0, 400)))
        self.report(f"{self.get_type_name()}: round {rnd}: {qm.MODE_NAMES[mode]} session in slot "
                    f"{ses.slot}, OP_INIT of {len(ses.message)} bytes")
        await self.submit_all({0: ses.parts[:]}, max_idle=SHORT_IDLE)
        kept = len(ses.message)
        slot_before = copy.deepcopy(self.model.ctx.slots[ses.slot])
        part = ses.part(gen, qm.OP_UPDATE, rng.randbytes(rng.randint(512, 2000)))
        exp = self.write_job(0, part)
        exp.may_abort = True
        seen = Event()
        watcher = cocotb.start_soon(self._watch(CTX_OP_RESTORE if point == "restore"
                                                else CTX_OP_COMMIT, seen))
        records = []
        drv.record_listeners.append(lambda q, rec, cycle: records.append(rec)
                                    if rec.tag == part.tag else None)
        await drv.doorbell(0)
        for _ in range(400):
            if seen.is_set() or records:
                break
            await ClockCycles(env.clk, 10)
        watcher.cancel()
        if not seen.is_set():
            self.fail(f"round {rnd} ({point}): the part's context store request was never "
                      f"seen")
        elif point == "restore":
            await ClockCycles(env.clk, rng.randint(0, 8))
        await env.csr.write(HceRegs.CTRL, HceRegs.CTRL_ENABLE | HceRegs.CTRL_ABORT)
        await drv.wait_all(max_idle=SHORT_IDLE)
        drv.record_listeners.pop()
        status = records[0].status if records else None
        want = qm.ST_ABORTED if point == "restore" else qm.ST_OK
        self.require(status == want, f"round {rnd} ({point}) {qm.MODE_NAMES[mode]} slot "
                     f"{ses.slot}: status {qm.STATUS_NAMES.get(status, status)}, expected "
                     f"{qm.STATUS_NAMES[want]}")
        if status != qm.ST_OK:
            # The part took no effect: the session is as it was before it.
            ses.message = ses.message[:kept]
            self.model.ctx.slots[ses.slot] = slot_before
        ses.part(gen, qm.OP_UPDATE, rng.randbytes(rng.randint(0, 300)))
        ses.part(gen, qm.OP_FINAL, rng.randbytes(rng.randint(0, 100)),
                 100 if mode in qm.XOF_MODES else 0)
        await self.submit_all({0: ses.parts[-2:]}, max_idle=SHORT_IDLE)
        self.check_sessions([ses])
        return status

    async def seq_body(self):
        env = self.env
        await self.prepare(latency=(0, 20), backpressure=0.0, ring_log2=3)
        outcomes = []
        for rnd in range(ROUNDS):
            status = await self._round(rnd)
            outcomes.append(f"{self.point}:{qm.STATUS_NAMES.get(status, status)}")
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {', '.join(outcomes)}; "
                    f"{env.cpl_sb.summary()}")
