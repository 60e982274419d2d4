"""CTRL.ABORT at every phase of a session part, then more parts and one-shot jobs on the cores.

Context store microarchitecture ("Restore", "Commit") and programming model ("What a failed
part does to the slot", "Abort"): an OP_UPDATE aborted before its commit ends ST_ABORTED and
leaves the slot as it was; one aborted once its commit has been asked for takes effect and
ends ST_OK. After either, the engine runs every later job as if no abort had come: the
session's next parts, and one-shot jobs of other modes. The phase is taken from the engine's
own ports at the top level (each core's context store request, response and partial-block
handshakes), not from a delay:

* restore: 0 to 12 eclk cycles after the handshake of the part's CTX_OP_RESTORE request;
* replay: 0 to 6 eclk cycles after the restore's response, while the slot's partial block
  (9 bytes to a block less one, so two or more words) is replayed ahead of the message;
* pass: 20 to 80 eclk cycles after the response, while the part's 1,200 to 2,000 bytes are
  hashed (at least 200 eclk cycles of compression in every mode of the test, so the abort
  lands before the part's commit);
* commit: at the handshake of the part's CTX_OP_COMMIT request (the part then takes effect).

Each round opens a session of SHA-256, SHA-512, SHA3-256 or SHAKE128 on a random slot, runs
the timed OP_UPDATE alone and aborts it at its phase; then, with nothing else in flight, one
one-shot job per core and one more (SHA-512, SHA3-512, SHAKE256, SHA-224 and SHA3-256 in
turn: on an idle block the dispatcher gives each core one, the aborted core among them), and
the session's last OP_UPDATE and OP_FINAL. The records and one-shot outputs are checked by
the environment (queue model and digest scoreboard against hashlib), the session's output
against the one-shot result over the parts that took effect; a part that ends ST_ABORTED is
left out and the queue model's slot put back. Every job must complete: a hang ends at the
driver's idle limit or the cycle watchdog.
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
PHASES = ("restore", "replay", "pass", "commit")
MODES = (qm.MODE_SHA256, qm.MODE_SHA512, qm.MODE_SHA3_256, qm.MODE_SHAKE128)
ONE_SHOT_MODES = (qm.MODE_SHA512, qm.MODE_SHA3_512, qm.MODE_SHAKE256, qm.MODE_SHA224,
                  qm.MODE_SHA3_256)
BLOCK = {qm.MODE_SHA256: 64, qm.MODE_SHA512: 128, qm.MODE_SHA3_256: 136,
         qm.MODE_SHAKE128: 168}
# A part of at most 2,000 bytes ends within a few thousand cycles: a hang shows in 15,000.
SHORT_IDLE = 15_000
# What each phase allows.
WANT = {"restore": qm.ST_ABORTED, "replay": qm.ST_ABORTED, "pass": qm.ST_ABORTED,
        "commit": qm.ST_OK}


class HceCtxAbortPhasesTest(HceCtxTestBase):
    """Abort of a session part at its restore, replay, pass and commit, and the jobs after."""

    max_cycles = 900_000

    def _bits(self, name):
        return int(getattr(self.env.dut, name).value)

    async def _watch_req(self, op, seen):
        """Set `seen` at the handshake of a context store request with opcode `op`."""
        dut = self.env.dut
        cores = self.env.cfg.num_cores
        while True:
            await RisingEdge(dut.eclk_i)
            fire = self._bits("ctx_req_valid") & self._bits("ctx_req_ready")
            if not fire:
                continue
            word = int(dut.ctx_req.value)
            width = len(dut.ctx_req.value) // cores
            for c in range(cores):
                elem = (word >> (c * width)) & ((1 << width) - 1)
                if fire >> c & 1 and elem >> (width - CTX_OP_W) == op:
                    seen.set()
                    return

    async def _watch_rsp(self, seen):
        """Set `seen` at the handshake of the restore's response (any core: one part runs)."""
        dut = self.env.dut
        while True:
            await RisingEdge(dut.eclk_i)
            if self._bits("ctx_rsp_valid") & self._bits("ctx_rsp_ready"):
                seen.set()
                return

    async def _round(self, rnd, phase):
        env = self.env
        rng = env.rng
        drv = env.driver
        gen = env.gen
        mode = MODES[(rnd // len(PHASES)) % len(MODES)]
        block = BLOCK[mode]
        ses = self.new_session(rng.randrange(env.cfg.num_ctx), 0, mode)
        if phase == "replay":
            init_len = block * rng.randint(0, 2) + rng.randint(9, block - 1)
        else:
            init_len = rng.randint(0, 400)
        ses.part(gen, qm.OP_INIT, rng.randbytes(init_len))
        self.report(f"{self.get_type_name()}: round {rnd} ({phase}): {qm.MODE_NAMES[mode]} "
                    f"session in slot {ses.slot}, OP_INIT of {init_len} bytes")
        await self.submit_all({0: ses.parts[:]}, max_idle=SHORT_IDLE)
        kept = len(ses.message)
        slot_before = copy.deepcopy(self.model.ctx.slots[ses.slot])
        part = ses.part(gen, qm.OP_UPDATE, rng.randbytes(rng.randint(1200, 2000)))
        exp = self.write_job(0, part)
        exp.may_abort = True
        seen = Event()
        if phase == "commit":
            watcher = cocotb.start_soon(self._watch_req(CTX_OP_COMMIT, seen))
        elif phase == "restore":
            watcher = cocotb.start_soon(self._watch_req(CTX_OP_RESTORE, seen))
        else:
            watcher = cocotb.start_soon(self._watch_rsp(seen))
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
            self.fail(f"round {rnd} ({phase}): the part's phase was never seen")
        else:
            delay = {"restore": (0, 12), "replay": (0, 6), "pass": (20, 80),
                     "commit": (0, 0)}[phase]
            await ClockCycles(env.dut.eclk_i, rng.randint(*delay))
        await env.csr.write(HceRegs.CTRL, HceRegs.CTRL_ENABLE | HceRegs.CTRL_ABORT)
        await drv.wait_all(max_idle=SHORT_IDLE)
        drv.record_listeners.pop()
        status = records[0].status if records else None
        want = WANT[phase]
        self.require(status == want, f"round {rnd} ({phase}) {qm.MODE_NAMES[mode]} slot "
                     f"{ses.slot}: status {qm.STATUS_NAMES.get(status, status)}, expected "
                     f"{qm.STATUS_NAMES[want]}")
        if status != qm.ST_OK:
            # The part took no effect: the session is as it was before it.
            ses.message = ses.message[:kept]
            self.model.ctx.slots[ses.slot] = slot_before
        # One one-shot job per core and one more, of other modes, with nothing else in flight.
        shots = [gen.hash_job(ONE_SHOT_MODES[(rnd + k) % len(ONE_SHOT_MODES)],
                              rng.randint(0, 600),
                              64 if ONE_SHOT_MODES[(rnd + k) % len(ONE_SHOT_MODES)] ==
                              qm.MODE_SHAKE256 else 0)
                 for k in range(env.cfg.num_cores + 1)]
        await self.submit_all({0: shots}, max_idle=SHORT_IDLE)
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
        rounds = len(PHASES) * 2
        for rnd in range(rounds):
            phase = PHASES[rnd % len(PHASES)]
            status = await self._round(rnd, phase)
            outcomes.append(f"{phase}:{qm.STATUS_NAMES.get(status, status)}")
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {', '.join(outcomes)}; "
                    f"{env.cpl_sb.summary()}")
