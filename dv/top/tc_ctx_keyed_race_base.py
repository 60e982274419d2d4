"""Base of the keyed-session race tests: a zeroization, a key reload or CTRL.ABORT issued at a
chosen delay across one part of an HMAC, KMAC or KMACXOF session.

Specification: programming model ("Keys and MAC jobs", "Multi-part sessions": checks C1 to C4,
"What a failed part does to the slot", "Abort", "Status codes"), context store
microarchitecture ("Keyed sessions", "Abort of a part") and key store microarchitecture
("Zeroization", "Operations", "Key use", the load count key_gen_t). What a raced part may end
with:

* a zeroization or a reload (a LOAD zeroizes the slot first) of the session's key slot:
  OP_INIT ST_OK, ST_KEY_ZEROIZED or ST_KEY_EMPTY (its key request found the slot closing or
  empty); OP_UPDATE, OP_FINAL and OP_SQUEEZE ST_OK, ST_KEY_ZEROIZED (the part used the key
  while the operation waited for it or cut it) or ST_KEY_CHANGED (the part's check C3 found
  another load count). No part that ends with a key status writes a byte at dst (its output
  buffer keeps its fill pattern). An OP_INIT that ends with one leaves its context slot as it
  was; the other parts end the session (the slot is empty: a later part gets
  ST_CTX_INVALID). A part that ended ST_OK took its whole effect with the old key; the
  session's next part then ends ST_KEY_CHANGED and the one after it ST_CTX_INVALID. An OP_INIT
  whose key request came after the reload's done report takes the new key (it cannot have
  used the old one: the done report follows the records of the slot's users) and its session
  goes on with it. The operation's done report follows the record of a raced part that
  ended ST_OK (it used the key). A part that ends ST_KEY_ZEROIZED is not checked so: its key
  request may have been answered ST_KEY_ZEROIZED while the slot was closing, and then it
  never was a user of the slot.
* CTRL.ABORT: ST_ABORTED with the slot as it was (the part is run again and the session
  goes on) or ST_OK with its whole effect; an aborted part's output buffer is untouched or
  holds a prefix of its output followed by zeros up to the output length (output already
  started is completed with zero bytes, so that no engine data reaches memory after the
  abort). CTRL.ABORT is no key operation: the key slot keeps its key and load count.

A delay of PRE runs the operation to its done report before the part is written: the part's
status is then exact (ST_KEY_CHANGED, or ST_KEY_EMPTY for an OP_INIT after a zeroization).
Delays are aclk cycles from the doorbell's SQ_TAIL write; a calibration session of each mode,
with no race, measures each part's record time from its doorbell, and the sweep takes
`points` delays from 0 (before the part's descriptor is fetched) to the record and
`TAIL` cycles past it, at a phase drawn from the seed. The memory answers after a fixed
20 cycles with no backpressure, so that a delay lands at the same place on every run of a
seed. The queue model (tc_ctx_model) predicts every part when it is written, on the slot as
the parts before it left it; after a raced part the test puts the model's slot and key store
where the record says the part left them, so that the parts written after it are predicted
exactly. Session outputs are also checked against one-shot results of the standard
library's hmac and the openssl command line (tc_ctx_base).
"""

import copy

import cocotb

import hce_ctx_model as cm
import hce_queue_model as qm
from hce_key_csr import HceKeyCsr
from hce_tb_clock import HceClockCycles, HceTbClock
from hce_tb_regs import HceRegs
from tc_ctx_base import POLICY_ALL, HceCtxTestBase

MEM_LATENCY = 20               # aclk cycles: first R beat after AR, B after the last W
SHORT_IDLE = 15_000            # a keyed part of a few blocks ends within a few thousand cycles
KEY_OP_CYCLES = 20_000         # a key operation reports within this (no user left behind)
DST_FILL = 0x5A                # hce_job_gen fills every output buffer with it
TAIL = 40                      # sweep points past the calibrated record
QUEUE = 0
KEEP = 1 << qm.FLAG_KEEP_CTX
PRE = "pre"                    # the operation done before the part is written
ZEROIZE = "zeroize"
RELOAD = "reload"
ABORT = "CTRL.ABORT"
ST = qm.STATUS_NAMES
OP_NAMES = {qm.OP_INIT: "OP_INIT", qm.OP_UPDATE: "OP_UPDATE", qm.OP_FINAL: "OP_FINAL",
            qm.OP_SQUEEZE: "OP_SQUEEZE"}
# Statuses a raced part may end with, by operation and opcode (see the module's description).
KEY_ALLOWED = {qm.OP_INIT: (qm.ST_OK, qm.ST_KEY_ZEROIZED, qm.ST_KEY_EMPTY),
               qm.OP_UPDATE: (qm.ST_OK, qm.ST_KEY_ZEROIZED, qm.ST_KEY_CHANGED),
               qm.OP_FINAL: (qm.ST_OK, qm.ST_KEY_ZEROIZED, qm.ST_KEY_CHANGED),
               qm.OP_SQUEEZE: (qm.ST_OK, qm.ST_KEY_ZEROIZED, qm.ST_KEY_CHANGED)}
ABORT_ALLOWED = (qm.ST_OK, qm.ST_ABORTED)
MODE_TEXT = {qm.MODE_SHA256: "HMAC-SHA-256", qm.MODE_SHA512: "HMAC-SHA-512",
             qm.MODE_KMAC128: "KMAC128", qm.MODE_KMAC256: "KMAC256",
             qm.MODE_KMACXOF128: "KMACXOF128", qm.MODE_KMACXOF256: "KMACXOF256"}


class HceCtxKeyedRaceBase(HceCtxTestBase):
    """Sessions, calibration, the raced part and the parts that read its slot after it."""

    # Sweep points per part, by configuration name (a subclass sets them).
    POINTS = {"secure_boot": 3, "datacenter_rot": 1}
    # The default race_body(): ACTION (ZEROIZE or RELOAD) swept over each (mode, opcodes) of
    # SWEEPS, on context slot 0 and key slot 0.
    ACTION = None
    SWEEPS = ()

    async def seq_body(self):
        env = self.env
        await self.prepare(latency=(MEM_LATENCY, MEM_LATENCY), backpressure=0.0, ring_log2=4)
        env.set_latency(read=(MEM_LATENCY, MEM_LATENCY), write=(0, 0),
                        write_resp=(MEM_LATENCY, MEM_LATENCY))
        self.key_csr = HceKeyCsr(env.csr, env.clk)
        self.model.keys = {}           # OP_MAC keys of the queue model
        self.key_ops = 0
        self.lines = []                # (what, delay, status) of every raced part
        await self.race_body()
        await env.driver.check_and_clear_irqs()
        self.report_lines()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {env.cpl_sb.summary()}")

    async def race_body(self):
        for mode, opcodes in self.SWEEPS:
            await self.key_sweep(self.ACTION, mode, opcodes, ctx_slot=0, key_slot=0)

    # ---- keys -------------------------------------------------------------------------------
    def random_key(self, mode):
        """1 to 64 bytes; KMAC keys mostly of 4 bytes and more (openssl's floor; shorter ones
        are checked against the context model only)."""
        rng = self.env.rng
        low = 4 if mode in qm.KMAC_MODES and rng.random() < 0.85 else 1
        return rng.randbytes(rng.choice([low, 16, 32, 64, rng.randint(low, 64)]))

    def _key_took_effect(self, slot, key):
        self.model.ctx.keys.load(slot, key, POLICY_ALL)
        self.model.keys[slot] = (bytes(key), POLICY_ALL)
        self.env.digest_sb.keys[slot] = bytes(key)

    def _key_gone(self, slot):
        self.model.ctx.keys.zeroize(slot)
        self.model.keys.pop(slot, None)
        self.env.digest_sb.keys.pop(slot, None)

    def _via_csr(self):
        """Every third key operation goes over the CSR path, the others over the key port."""
        self.key_ops += 1
        return self.key_ops % 3 == 0

    async def key_op(self, op, slot, key=b"", via_csr=None):
        """ZEROIZE or RELOAD (a LOAD) of `slot`; returns (refusal reason, aclk cycle of the
        done report as the testbench sees it, path). The models follow only once the test
        says the operation took effect (apply_key_op)."""
        env = self.env
        csr = self._via_csr() if via_csr is None else via_csr
        if op == ZEROIZE:
            reason = await (self.key_csr.zeroize(slot) if csr else
                            env.key.zeroize(slot, max_cycles=KEY_OP_CYCLES))
        else:
            reason = await (self.key_csr.load(slot, key, POLICY_ALL) if csr else
                            env.key.load(slot, key, POLICY_ALL, max_cycles=KEY_OP_CYCLES))
        return reason, HceTbClock.cycle(), "CSR path" if csr else "key port"

    def apply_key_op(self, op, slot, key=b""):
        if op == ZEROIZE:
            self._key_gone(slot)
        else:
            self._key_took_effect(slot, key)

    async def load_key(self, slot, key):
        reason, _, path = await self.key_op(RELOAD, slot, key)
        self.require(reason == 0, f"load of key slot {slot} over the {path}: refused with "
                     f"reason {reason}")
        self.apply_key_op(RELOAD, slot, key)

    # ---- sessions ---------------------------------------------------------------------------
    def keyed_session(self, ctx_slot, queue, mode, key_slot, key):
        _, s_str = self.random_strings(mode)
        return self.new_session(ctx_slot, queue, mode, s_str=s_str, key_slot=key_slot, key=key,
                                hmac_session=mode in qm.SHA2_MODES)

    def part_args(self, ses, opcode, keep=False):
        """(msg, out_len, flags) of a part with a core pass: an OP_UPDATE of a block and more,
        an OP_SQUEEZE across a rate block; OP_INIT always has one (the key block or the KMAC
        prefixes)."""
        rng = self.env.rng
        bb = qm.BLOCK_BYTES[ses.mode]
        flags = KEEP if keep else 0
        if opcode == qm.OP_INIT:
            return rng.randbytes(rng.randint(0, bb + bb // 2)), 0, 0
        if opcode == qm.OP_UPDATE:
            return rng.randbytes(bb + rng.randint(0, bb - 1)), 0, 0
        if opcode == qm.OP_FINAL:
            out_len = 0
            if ses.mode in qm.KMAC_MODES:
                out_len = rng.choice([0, 16, rng.randint(1, 64)])
            return rng.randbytes(rng.randint(0, bb)), out_len, flags
        return b"", rng.randint(bb + 1, 2 * bb), flags

    async def flush(self, queue_parts):
        """queue -> descriptors: write them, ring, wait for every record."""
        if any(queue_parts.values()):
            await self.submit_all(queue_parts, max_idle=SHORT_IDLE)

    def opening(self, ses, opcode, keep_final):
        """The parts that set the session up for a raced `opcode`."""
        gen = self.env.gen
        parts = []
        if opcode != qm.OP_INIT:
            parts.append(ses.part(gen, qm.OP_INIT, *self.part_args(ses, qm.OP_INIT)))
        if opcode == qm.OP_SQUEEZE:
            msg, _, _ = self.part_args(ses, qm.OP_FINAL)
            parts.append(ses.part(gen, qm.OP_FINAL, msg, self.env.rng.randint(1, 60), KEEP))
        return parts

    def probe(self, ses, opcode):
        """A part on ses's slot that is not one of ses's parts (it must fail)."""
        out_len = 16 if opcode in (qm.OP_FINAL, qm.OP_SQUEEZE) else 0
        msg = b"" if opcode == qm.OP_SQUEEZE else self.env.rng.randbytes(10)
        return self.env.gen.session_part(opcode, ses.mode, ses.slot, msg, out_len)

    def untouched(self, desc):
        """desc's output buffer holds its fill pattern."""
        if desc.opcode not in (qm.OP_FINAL, qm.OP_SQUEEZE):
            return True
        length = desc.out_len or qm.DIGEST_BYTES[desc.mode]
        return self.env.mem.read(desc.dst_addr, length) == bytes([DST_FILL]) * length

    def zero_filled(self, desc, output):
        """The output buffer of an aborted part: untouched, or a prefix of the part's output
        followed by zeros up to the output length (programming model, "Abort": output
        already started is completed with zero bytes)."""
        if self.untouched(desc):
            return True
        got = self.env.mem.read(desc.dst_addr, len(output))
        k = 0
        while k < len(output) and got[k] == output[k]:
            k += 1
        return not any(got[k:])

    # ---- calibration ------------------------------------------------------------------------
    async def calibrate(self, mode, opcodes, ctx_slot, key_slot):
        """One session of `mode` with every part of `opcodes`, each part alone: returns
        {opcode: aclk cycles from its doorbell to its record}."""
        key = self.random_key(mode)
        await self.load_key(key_slot, key)
        ses = self.keyed_session(ctx_slot, QUEUE, mode, key_slot, key)
        times = {}
        for opcode in (qm.OP_INIT, qm.OP_UPDATE, qm.OP_FINAL, qm.OP_SQUEEZE):
            if opcode == qm.OP_SQUEEZE and qm.OP_SQUEEZE not in opcodes:
                continue
            keep = opcode == qm.OP_FINAL and qm.OP_SQUEEZE in opcodes
            status, rel, _ = await self.race(ses, opcode, *self.part_args(ses, opcode, keep))
            if status != qm.ST_OK:
                self.fail(f"{MODE_TEXT[mode]} calibration {OP_NAMES[opcode]}: "
                          f"{ST.get(status, status)} with no race")
            times[opcode] = rel
        self.check_sessions([ses])
        self.report(f"{self.get_type_name()}: {MODE_TEXT[mode]} calibration, aclk cycles from "
                    f"the doorbell to the record: "
                    + ", ".join(f"{OP_NAMES[k]} {v}" for k, v in times.items()))
        return times

    def delays(self, record_time):
        """The sweep's delays for a part whose record comes record_time cycles after its
        doorbell."""
        span = record_time + TAIL
        points = self.POINTS[self.env.cfg.name]
        step = max(1, span // points)
        phase = self.env.rng.randrange(step)
        return [phase + i * step for i in range(points)]

    # ---- the raced part ---------------------------------------------------------------------
    async def race(self, ses, opcode, msg, out_len, flags, delay=None, action=None,
                   new_key=b"", others=()):
        """Write one part of ses (and `others`: (queue, descriptor) of other sessions, written
        and rung with it), ring, and issue `action` on the session's key slot (or CTRL.ABORT)
        `delay` aclk cycles after the doorbell (PRE: done before the part is written); wait for
        every record and the action's report. Puts the model where the record says the part
        left the slot and the key store. Returns (status, record time from the doorbell,
        desc)."""
        env = self.env
        drv = env.driver
        kslot = ses.key_slot
        slot_before = copy.deepcopy(self.model.ctx.slots[ses.slot])
        kept, outs = len(ses.message), len(ses.out_lens)
        raced = action is not None and delay != PRE
        if action is not None and delay == PRE:
            reason, _, path = await self.key_op(action, kslot, new_key)
            self.require(reason == 0, f"{action} of key slot {kslot} over the {path}: refused "
                         f"with reason {reason}")
            self.apply_key_op(action, kslot, new_key)
            if action == RELOAD and opcode == qm.OP_INIT:
                ses.key = new_key
        desc = ses.part(env.gen, opcode, msg, out_len, flags)
        exp = self.write_job(QUEUE, desc)
        if raced:
            allowed = ABORT_ALLOWED if action == ABORT else KEY_ALLOWED[opcode]
            exp.alt_status = tuple(s for s in allowed if s not in (qm.ST_OK, qm.ST_ABORTED))
            exp.may_abort = action == ABORT
        queues = {QUEUE}
        for q, other in others:
            self.write_job(q, other)
            queues.add(q)
        got = []

        def on_record(q, rec, cycle):
            if q == QUEUE and rec.tag == desc.tag and not got:
                got.append((rec, cycle))

        drv.record_listeners.append(on_record)
        for q in sorted(queues):
            await drv.doorbell(q)
        start = HceTbClock.cycle()
        task = cocotb.start_soon(self._act(action, kslot, delay, new_key)) if raced else None
        await drv.wait_all(max_idle=SHORT_IDLE)
        done = await task if task is not None else None
        drv.record_listeners.remove(on_record)
        status = got[0][0].status if got else None
        rec_cycle = got[0][1] if got else None
        what = (f"{MODE_TEXT[ses.mode]} {OP_NAMES[opcode]} (ctx slot {ses.slot}, key slot "
                f"{kslot}), {action} at d={delay}")
        if action is not None:
            self.lines.append((f"{action}: {MODE_TEXT[ses.mode]} {OP_NAMES[opcode]}", delay,
                               ST.get(status, status)))
        if status != qm.ST_OK:
            # The part took no effect on the session's bytes (its slot follows below).
            ses.message = ses.message[:kept]
            ses.out_lens = ses.out_lens[:outs]
            ses.parts.remove(desc)
        if raced:
            self._settle(ses, desc, msg, action, status, rec_cycle, done, slot_before,
                         new_key, what)
        elif action is not None:
            want = self._pre_status(opcode, action)
            self.require(status == want, f"{what}: status {ST.get(status, status)}, the "
                         f"specification {ST[want]}")
        if status == qm.ST_ABORTED:
            self.require(self.zero_filled(desc, exp.output), f"{what}: ST_ABORTED but its "
                         f"output buffer is neither untouched nor a prefix of its output "
                         f"followed by zeros")
        elif status not in (qm.ST_OK, None):
            self.require(self.untouched(desc), f"{what}: status {ST.get(status, status)} but "
                         f"its output buffer holds bytes other than its fill pattern")
        return status, (rec_cycle - start) if rec_cycle is not None else None, desc

    @staticmethod
    def _pre_status(opcode, action):
        if opcode == qm.OP_INIT:
            return qm.ST_KEY_EMPTY if action == ZEROIZE else qm.ST_OK
        return qm.ST_KEY_CHANGED

    async def _act(self, action, kslot, delay, new_key):
        """The raced action; returns (reason, done report cycle, path) of a key operation."""
        env = self.env
        if delay:
            await HceClockCycles(env.clk, delay)
        if action == ABORT:
            await env.csr.write(HceRegs.CTRL, HceRegs.CTRL_ENABLE | HceRegs.CTRL_ABORT)
            return None
        return await self.key_op(action, kslot, new_key)

    def _settle(self, ses, desc, msg, action, status, rec_cycle, done, slot_before, new_key,
                what):
        """The checks of a raced part and the model put where its record says."""
        opcode = desc.opcode
        allowed = ABORT_ALLOWED if action == ABORT else KEY_ALLOWED[opcode]
        if status not in allowed:
            self.fail(f"{what}: status {ST.get(status, status)}, the specification allows "
                      f"{[ST[s] for s in allowed]}")
        ctx = self.model.ctx
        if action == ABORT:
            if status != qm.ST_OK:
                ctx.slots[ses.slot] = slot_before
            return
        reason, done_cycle, path = done
        self.require(reason == 0, f"{what}: the {action} over the {path} was refused with "
                     f"reason {reason}")
        if status == qm.ST_OK and rec_cycle is not None and rec_cycle > done_cycle and \
                not (action == RELOAD and opcode == qm.OP_INIT):
            self.fail(f"{what}: the {action}'s done report ({path}, aclk {done_cycle}) came "
                      f"before the record of the part that used the key (ST_OK, aclk "
                      f"{rec_cycle})")
        self.apply_key_op(action, ses.key_slot, new_key)
        if status == qm.ST_OK:
            if action == RELOAD and opcode == qm.OP_INIT and rec_cycle is not None and \
                    rec_cycle > done_cycle:
                # The OP_INIT fetched the new key: predict it again on the slot as it was.
                ctx.slots[ses.slot] = slot_before
                ses.key = new_key
                res = ctx.run(desc, msg, ses.n_str + ses.s_str)
                self.require(res.status == qm.ST_OK, f"{what}: the context model gives "
                             f"{ST.get(res.status, res.status)} for the OP_INIT with the new key")
            return
        if opcode == qm.OP_INIT or status not in (qm.ST_KEY_ZEROIZED, qm.ST_KEY_CHANGED):
            ctx.slots[ses.slot] = slot_before
        else:
            ctx.slots[ses.slot] = slot_before
            ctx._clear(ses.slot, cm.PartResult(qm.ST_OK))

    def session_open(self, ses):
        """The session holds its slot after its parts so far (its last part was an OP_INIT or
        OP_UPDATE, or an OP_FINAL or OP_SQUEEZE with FLAG_KEEP_CTX)."""
        return self.model.ctx.state_of(ses.slot) != cm.CTX_ST_EMPTY and bool(ses.parts) and \
            (ses.parts[-1].opcode in (qm.OP_INIT, qm.OP_UPDATE) or ses.parts[-1].flags & KEEP)

    async def after_key_race(self, ses, opcode, status):
        """The parts that read the slot after a raced zeroization or reload: the session's
        next part (ST_KEY_CHANGED where the raced part left the session open, then a probe
        that ends ST_CTX_INVALID; else ST_CTX_INVALID). An OP_INIT bound to a reloaded key
        goes on with it to its OP_FINAL instead."""
        gen = self.env.gen
        open_now = status == qm.ST_OK and self.session_open(ses)
        if open_now and self.model.ctx.keys.gen[ses.key_slot] == self._bound_gen(ses.slot):
            final = ses.part(gen, qm.OP_FINAL, *self.part_args(ses, qm.OP_FINAL))
            await self.flush({QUEUE: [final]})
            self.check_sessions([ses])
            return
        nxt = qm.OP_SQUEEZE if open_now and ses.parts[-1].flags & KEEP and \
            ses.parts[-1].opcode in (qm.OP_FINAL, qm.OP_SQUEEZE) else qm.OP_FINAL
        # The probe after an ST_KEY_CHANGED one: the session is gone (a probe after an
        # ST_CTX_INVALID one would show nothing new).
        probes = [self.probe(ses, nxt)] + ([self.probe(ses, qm.OP_UPDATE)] if open_now else [])
        _, exps = await self.submit_all({QUEUE: probes}, max_idle=SHORT_IDLE)
        got = [exp.status for exp in exps]
        want = [qm.ST_KEY_CHANGED, qm.ST_CTX_INVALID] if open_now else [qm.ST_CTX_INVALID]
        what = f"{MODE_TEXT[ses.mode]} after the raced {OP_NAMES[opcode]} ({ST.get(status)})"
        self.require(got == want, f"{what}: the model gives {[ST[s] for s in got]} for the next "
                     f"parts, the specification {[ST[s] for s in want]}")
        first = probes[0]
        self.require(self.untouched(first), f"{what}: the failed {OP_NAMES[nxt]} wrote at dst")
        if any(d.opcode in (qm.OP_FINAL, qm.OP_SQUEEZE) for d in ses.parts):
            self.check_sessions([ses])

    def _bound_gen(self, ctx_slot):
        hdr = cm.unpack_header(self.model.ctx.slots[ctx_slot].words[cm.CTX_WORD_HDR] or 0)
        return hdr["key_gen"]

    async def key_sweep(self, action, mode, opcodes, ctx_slot, key_slot, others=None):
        """Calibrate `mode`, then for each raced opcode a PRE round and the sweep's delays."""
        times = await self.calibrate(mode, opcodes, ctx_slot, key_slot)
        for opcode in opcodes:
            rec = times.get(opcode)
            if rec is None:
                continue
            for delay in [PRE] + self.delays(rec):
                await self.key_round(action, mode, opcode, ctx_slot, key_slot, delay, others)

    async def key_round(self, action, mode, opcode, ctx_slot, key_slot, delay, others=None):
        """A new key and session, the raced part, the parts after it."""
        key = self.random_key(mode)
        await self.load_key(key_slot, key)
        ses = self.keyed_session(ctx_slot, QUEUE, mode, key_slot, key)
        keep = opcode == qm.OP_SQUEEZE or (opcode == qm.OP_FINAL and mode in qm.XOF_MODES)
        await self.flush({QUEUE: self.opening(ses, opcode, keep)})
        args = self.part_args(ses, opcode, keep=keep and self.env.rng.random() < 0.5
                              if opcode == qm.OP_SQUEEZE else keep)
        new_key = self.random_key(mode) if action == RELOAD else b""
        status, _, _ = await self.race(ses, opcode, *args, delay=delay, action=action,
                                       new_key=new_key, others=others() if others else ())
        await self.after_key_race(ses, opcode, status)
        return status

    def report_lines(self):
        by_part = {}
        for what, delay, status in self.lines:
            by_part.setdefault(what, []).append(f"{delay}:{status}")
        for what, items in by_part.items():
            self.report(f"{self.get_type_name()}: {what}: d:status {', '.join(items)}")
