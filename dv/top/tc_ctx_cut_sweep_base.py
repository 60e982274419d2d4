"""Base of the sweeps of a cut (CTRL.ABORT or a queue disable) over one session part, cycle by
cycle.

Programming model ("Multi-part sessions", "What a failed part does to the slot", "Abort",
"Status codes"), context store microarchitecture ("Commit", "Abort of a part") and framing unit
microarchitecture ("Queue abort"): a part that CTRL.ABORT or a queue disable (QCTRL.ENABLE 0
while the part ran) hits ends either ST_ABORTED, with its slot as it was, or ST_OK, with its
whole effect; no other status. The status and the slot agree: the parts after it, and every
later job, run as if an ST_ABORTED part had not been submitted.

A sweep runs one round shape of a subclass (the parts that set the slot up, the timed part, the
parts that read the slot after it) many times with the same timing: memory at a fixed
20-cycle latency (first R beat 20 aclk cycles after AR, B 20 cycles after the last W), no
backpressure, one queue, nothing else in flight while the timed part runs. Its first round is
the calibration: the timed part runs without a cut, and the test measures, in aclk cycles from
the return of the doorbell's SQ_TAIL write, the part's descriptor fetch (its AR), its first
restore request and its end request at the context store (the first CTX_OP_RESTORE, and the
first CTX_OP_COMMIT or CTX_OP_CLEAR, request handshake of any core: hce_top's ctx_req_valid,
ctx_req_ready and ctx_req.op), its first output write (AW handshake into its buffer) and its
completion record. The sweep then repeats the round with the cut d aclk cycles after the
doorbell: first for every `sparse`-th d of a grid from the descriptor fetch (or from
`sparse_before` before the end request) to `tail` past the record, the grid's phase drawn from
the seed; then for every d, not yet run, within `margin` of the part's end (from the end
request, or the first output write of a part with none, to the later of the two) and within
`margin` of every pair of neighbouring grid points whose statuses differ (where the cut stops
hitting the part in its engine, or starts to: the end as the design decides it, whatever the
configuration's timing). A cut is:

* CTRL.ABORT: CTRL written with ENABLE and ABORT;
* a queue disable: QCTRL.ENABLE of queue 0 written 0, then 1 once QSTATUS.BUSY reads 0.

The queue model (tc_ctx_model) predicts every part when it is written, on the slot as the parts
before it left it; the timed part may end ST_ABORTED (the completion scoreboard then takes
ST_ABORTED with out_bytes 0), and when it does its slot in the model is put back and the
session forgets the part, so that the parts written after it are predicted on the slot as it
was. Outputs of sessions are also checked against one long one-shot output (hashlib,
pycryptodome) over the parts that took effect. Every error found between one timed part and the
next is also reported with the round's d and the timed part's status, and the case's report
line lists the rounds by status and the d of every failing round.
"""

import copy

import cocotb
from cocotb.triggers import Event

import hce_queue_model as qm
from hce_tb_clock import HceClockCycles, HceTbClock
from hce_tb_regs import HceRegs
from tc_ctx_abort_phases import (CTX_OP_COMMIT, CTX_OP_RESTORE, ONE_SHOT_MODES, SHORT_IDLE,
                                 HceCtxAbortPhasesTest)

CTX_OP_CLEAR = 2               # ctx_op_e
MEM_LATENCY = 20               # aclk cycles: the "20-cycle memory"
CUT_ABORT = "CTRL.ABORT"
CUT_QDISABLE = "queue disable"
QUEUE = 0
# QSTATUS reads while waiting for a disabled queue to drain; each read takes several cycles,
# and an aborted part drains within a few hundred.
QSTATUS_POLLS = 400
KEEP = 1 << qm.FLAG_KEEP_CTX
ST_NAMES = qm.STATUS_NAMES


class HceCtxCutSweepBase(HceCtxAbortPhasesTest):
    """Calibration, cut and bookkeeping of the session-part sweeps; subclasses write rounds."""

    # Sweep grid, in aclk cycles (see the module's description); a subclass sets it per
    # configuration name in GRID, each value (margin, sparse, sparse_before, tail).
    GRID = {}
    # Configurations whose model is too slow for every session shape of a case within the
    # simulation's cycle budget: there a case sweeps its first shape only.
    FIRST_ONLY = ("datacenter_rot",)

    async def seq_body(self):
        env = self.env
        await self.prepare(latency=(MEM_LATENCY, MEM_LATENCY), backpressure=0.0, ring_log2=4)
        env.set_latency(read=(MEM_LATENCY, MEM_LATENCY), write=(0, 0),
                        write_resp=(MEM_LATENCY, MEM_LATENCY))
        self.pending = []          # descriptors written with the next flush
        self.to_check = []         # sessions whose outputs the next flush completes
        self.what = ""
        self.round_no = 0
        self.prev = None           # (d, status) of the last timed part
        self.mark = 0              # errors counted at the last checkpoint
        self.failed = []
        await self.sweep_body()
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {env.cpl_sb.summary()}")

    async def sweep_body(self):
        raise NotImplementedError

    # ---- submission -------------------------------------------------------------------------
    async def flush(self, descs=()):
        """Write the pending descriptors and descs on the queue, wait for every record, then
        check the sessions that the pending ones completed."""
        jobs = self.pending + list(descs)
        self.pending = []
        if jobs:
            await self.submit_all({QUEUE: jobs}, max_idle=SHORT_IDLE)
        for ses in self.to_check:
            self.check_session(ses)
        self.to_check = []

    def probe(self, ses, opcode, out_len=0, msg=b""):
        """A part on ses's slot that is not one of ses's parts (its record says what the slot
        holds: ST_CTX_INVALID where the slot is not in the state the opcode needs)."""
        return self.env.gen.session_part(opcode, ses.mode, ses.slot, msg, out_len)

    def one_shots(self, session_mode):
        """One one-shot job per core and one more, of modes other than the session's: written
        with nothing else in flight, they give every core one (the one that ran the timed part
        among them; the dispatcher gives each idle core a job)."""
        env = self.env
        modes = [m for m in ONE_SHOT_MODES if m != session_mode]
        jobs = []
        for k in range(env.cfg.num_cores + 1):
            mode = modes[(self.round_no + k) % len(modes)]
            jobs.append(env.gen.hash_job(mode, env.rng.randint(0, 400),
                                         64 if mode in qm.XOF_MODES else 0))
        return jobs

    # ---- the cut ----------------------------------------------------------------------------
    async def cut(self, how):
        env = self.env
        if how == CUT_ABORT:
            await env.csr.write(HceRegs.CTRL, HceRegs.CTRL_ENABLE | HceRegs.CTRL_ABORT)
            return
        await env.csr.qwrite(QUEUE, HceRegs.QCTRL, HceRegs.qctrl_value(enable=False))
        for _ in range(QSTATUS_POLLS):
            if not await env.csr.qread(QUEUE, HceRegs.QSTATUS) & HceRegs.QSTATUS_BUSY:
                break
        else:
            self.fail(f"queue {QUEUE} disabled: QSTATUS.BUSY still 1 after {QSTATUS_POLLS} "
                      f"reads")
        await env.csr.qwrite(QUEUE, HceRegs.QCTRL, HceRegs.qctrl_value())

    async def _stamp(self, op, times, key):
        """times[key]: the aclk cycle of the first context store request handshake with op."""
        seen = Event()
        await self._watch_req(op, seen)
        times.setdefault(key, HceTbClock.cycle())

    async def timed(self, ses, opcode, msg=b"", out_len=0, flags=0, delay=None, how=CUT_ABORT):
        """Write one part of ses alone, ring the doorbell and, unless delay is None, cut it
        `delay` aclk cycles later; wait for its record. Returns its status and, for the
        calibration (delay None), the times measured from the doorbell."""
        env = self.env
        drv = env.driver
        self.checkpoint()
        slot_before = copy.deepcopy(self.model.ctx.slots[ses.slot])
        kept = len(ses.message)
        outs = len(ses.out_lens)
        desc = ses.part(env.gen, opcode, msg, out_len, flags)
        exp = self.write_job(QUEUE, desc)
        exp.may_abort = delay is not None
        times = {}
        records = []
        tasks = []
        if delay is None:
            dst_end = desc.dst_addr + len(exp.output)
            lanes = env.cfg.axi_data_w // 8
            desc_addr = self.model.sq_slot_addr(QUEUE, exp.sq_index)

            def on_aw(addr, beats, cycle):
                if exp.output and addr < dst_end and desc.dst_addr < addr + beats * lanes:
                    times.setdefault("write", cycle)

            def on_ar(addr, length, cycle):
                if addr <= desc_addr < addr + length:
                    times.setdefault("fetch", cycle)

            env.wr.aw_listeners.append(on_aw)
            env.rd.ar_listeners.append(on_ar)
            for op, key in ((CTX_OP_RESTORE, "restore"), (CTX_OP_COMMIT, "end"),
                            (CTX_OP_CLEAR, "end")):
                tasks.append(cocotb.start_soon(self._stamp(op, times, key)))

        def on_record(q, rec, cycle):
            if rec.tag == desc.tag:
                records.append(rec)
                times.setdefault("record", cycle)

        drv.record_listeners.append(on_record)
        await drv.doorbell(QUEUE)
        start = HceTbClock.cycle()
        if delay is not None:
            if delay:
                await HceClockCycles(env.clk, delay)
            await self.cut(how)
        await drv.wait_all(max_idle=SHORT_IDLE)
        drv.record_listeners.remove(on_record)
        for task in tasks:
            task.cancel()
        if delay is None:
            env.wr.aw_listeners.remove(on_aw)
            env.rd.ar_listeners.remove(on_ar)
        status = records[0].status if records else None
        if status != qm.ST_OK:
            # The part took no effect: the slot and the session are as before it.
            ses.message = ses.message[:kept]
            ses.out_lens = ses.out_lens[:outs]
            ses.parts.remove(desc)
            self.model.ctx.slots[ses.slot] = slot_before
        if delay is not None and status not in (qm.ST_OK, qm.ST_ABORTED):
            self.fail(f"{self.what} d={delay}: {how} of the part: status "
                      f"{ST_NAMES.get(status, status)}, where only ST_ABORTED or ST_OK may "
                      f"come")
        return status, {key: cycle - start for key, cycle in times.items()}

    # ---- the sweep --------------------------------------------------------------------------
    def shapes(self, seq):
        """The session shapes of a case that this configuration sweeps (see FIRST_ONLY)."""
        return seq[:1] if self.env.cfg.name in self.FIRST_ONLY else seq

    def grid(self, rel):
        """The sparse grid and the dense windows around the calibration's end (see the
        module's description)."""
        margin, sparse, sparse_before, tail = self.GRID[self.env.cfg.name]
        ends = [rel[k] for k in ("write", "end") if k in rel] or [rel["record"]]
        first = rel.get("end", min(ends))
        start = rel.get("fetch", 0) if sparse_before is None else max(0, first - sparse_before)
        grid = range(start + self.env.rng.randrange(sparse), rel["record"] + tail + 1, sparse)
        dense = range(max(0, first - margin), max(ends) + margin + 1)
        return list(grid), set(dense), margin

    async def sweep(self, what, round_fn, how=CUT_ABORT, close=None):
        """Calibrate round_fn (a coroutine function of (delay, how) that runs one round and
        returns the timed part's status and times), run it at every d of the sparse grid,
        then at every d of the dense windows not yet run; close() then queues the parts that
        end the sessions still open."""
        env = self.env
        self.what = f"{what}, {how}"
        self.round_no = 0
        self.checkpoint()
        self.prev = None
        self.failed = []
        status, rel = await round_fn(None, how)
        self.prev = ("calibration", status)
        if status != qm.ST_OK or "record" not in rel:
            self.fail(f"{self.what}: calibration round without a cut ended "
                      f"{ST_NAMES.get(status, status)}")
            return
        times = ", ".join(f"{k} {v}" for k, v in sorted(rel.items(), key=lambda kv: kv[1]))
        grid, dense, margin = self.grid(rel)
        if len(grid) < 2:
            self.fail(f"{self.what}: the calibration ({times}) leaves no window to sweep")
            return
        self.report(f"{self.get_type_name()}: {self.what}: calibration (aclk cycles after the "
                    f"doorbell): {times}; sparse grid d = {grid[0]} to {grid[-1]} every "
                    f"{grid[1] - grid[0]}")
        results = {}
        for delay in grid:
            results[delay] = await self._round(round_fn, delay, how)
        # Every d between two grid points whose statuses differ, and `margin` either side.
        for a, b in zip(grid, grid[1:]):
            if results[a] != results[b]:
                dense.update(range(max(0, a - margin), b + margin + 1))
        for delay in sorted(dense - set(results)):
            results[delay] = await self._round(round_fn, delay, how)
        if close is not None:
            close()
        await self.flush()
        self.checkpoint()
        by_status = {}
        changes = []
        last = None
        for delay in sorted(results):
            name = ST_NAMES.get(results[delay], results[delay])
            by_status.setdefault(name, []).append(delay)
            if last is not None and name != last[1]:
                changes.append(f"{last[1]} at {last[0]}, {name} at {delay}")
            last = (delay, name)
        counts = ", ".join(f"{name} {len(ds)} (d {ds[0]}..{ds[-1]})"
                           for name, ds in sorted(by_status.items()))
        counts += f"; status changes: {'; '.join(changes) or 'none'}"
        failed = sorted(d for d in self.failed if isinstance(d, int))
        failed_text = ", ".join([str(d) for d in self.failed if not isinstance(d, int)]
                                + ([self._spans(failed)] if failed else [])) or "none"
        self.report(f"{self.get_type_name()}: {self.what}: {len(results)} rounds: {counts}; "
                    f"failing rounds: {failed_text}")

    async def _round(self, round_fn, delay, how):
        self.round_no += 1
        # In the simulation's log only: the round that a bound checker's stop ends.
        print(f"{self.get_type_name()}: {self.what}: round d={delay}", flush=True)
        status, _ = await round_fn(delay, how)
        self.prev = (delay, status)
        return status

    @staticmethod
    def _spans(ds):
        """Sorted d values as runs of consecutive values, e.g. "3..40, 44"."""
        runs = []
        for d in ds:
            if runs and d == runs[-1][1] + 1:
                runs[-1][1] = d
            else:
                runs.append([d, d])
        return ", ".join(f"{a}..{b}" if a != b else f"{a}" for a, b in runs)

    def checkpoint(self):
        """Errors found since the last checkpoint belong to the round before (its timed part
        and the parts that read its slot after it are done by now)."""
        errors = self.env.all_errors()
        now = len(errors)
        if now > self.mark and self.prev is not None:
            delay, status = self.prev
            self.failed.append(delay)
            # The errors themselves are listed at the end of the case; the simulation's log
            # has them at once too, for a case that a bound checker's stop ends.
            for error in errors[self.mark:]:
                print(f"{self.get_type_name()}: {self.what} d={delay}: {error}", flush=True)
            self.fail(f"{self.what} d={delay}: the timed part ended "
                      f"{ST_NAMES.get(status, status)}; {now - self.mark} check(s) failed "
                      f"from it to the next round's timed part (listed with the others)")
            now += 1
        self.mark = now
