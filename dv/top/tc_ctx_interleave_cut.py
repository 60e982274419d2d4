"""Interleaved multi-part sessions on every queue, parts back to back, with queue disables and
CTRL.ABORT at seeded cycles.

Programming model ("Multi-part sessions", "Ordering within a queue and across queues", "What
a failed part does to the slot", "Abort", "Status codes") and dispatcher microarchitecture
("Slot table entries in the window", "Park choice", "Context hold"): a part whose slot is held
by earlier parts of its queue runs behind them on their core or waits in its queue's park
register, never on a second core; a part whose slot is held by another queue ends at once
with ST_CTX_BUSY and changes nothing; a part that CTRL.ABORT or a queue disable finds in an
engine ends ST_ABORTED with its slot as it was, or ST_OK with its whole effect; jobs of other
queues complete correctly.

The test runs rounds over a pool of context slots (12 at Datacenter-RoT, all 4 at
Secure-boot). Each slot holds at most one session at a time, of a random mode (SHA-2, SHA-3,
SHAKE, cSHAKE with random N and S) on a random queue; when a session ends, the next session
on that slot is opened on a queue drawn again, so a slot moves between queues (shared slots)
while other slots run beside it (distinct slots). A round is one of:

* plain: every session in the round gets one to four parts written back to back (OP_INIT,
  OP_UPDATE, OP_FINAL with or without FLAG_KEEP_CTX, OP_SQUEEZE), and a session that ends may
  be followed at once by a new session on the same slot and queue;
* queue disable: one queue (drawn) has QCTRL.ENABLE written 0 at a seeded cycle after the
  doorbells, then 1 once QSTATUS.BUSY reads 0; that queue's sessions get one part each in the
  round, the other queues' sessions parts as in a plain round;
* CTRL.ABORT at a seeded cycle after the doorbells; every session gets one part.

Parts are small (0 bytes to a block or rate and a byte over, a few up to 400 bytes), so that
dispatches, retires and park moves of one slot follow each other within a few cycles; in the
rounds with a cut half of them are one to four blocks, so that the cut often finds a part in
an engine. 30 rounds at Datacenter-RoT and 36 at Secure-boot, in random order of kind (a
third each), then plain rounds that close every open session. The
parts of a queue are interleaved at random, keeping each session's order. Besides the
sessions, each round sends 0-byte OP_UPDATE probes from two queues at once to slots that no
session part of the round uses: each ends as the model says or with ST_CTX_BUSY (another
queue's probe holds the slot), and either way changes nothing.

Every record is checked against the context model (tc_ctx_model), predicted when the part is
written; a part that may meet a cut (a part of the disabled queue, every part of an abort
round) may also end ST_ABORTED, and then its slot is put back in the model and the part is
dropped from its session, which goes on in a later round. Each session that ends is checked
against one long one-shot output of hashlib or pycryptodome over the parts that took effect.
The seed is printed by the base; the case runs under its cycle watchdog (max_cycles).
"""

import copy

import cocotb

import hce_queue_model as qm
from hce_tb_clock import HceClockCycles, HceTbClock
from hce_tb_regs import HceRegs
from tc_ctx_base import HceCtxTestBase

MODES = qm.SHA2_MODES + qm.SHA3_MODES + qm.SHAKE_MODES + qm.CSHAKE_MODES
KEEP = 1 << qm.FLAG_KEEP_CTX
ROUNDS = {"datacenter_rot": 30, "secure_boot": 36}
POOL = {"datacenter_rot": 12, "secure_boot": 4}
PLAIN, QDISABLE, ABORT = "plain", "queue disable", "CTRL.ABORT"
QSTATUS_POLLS = 400
IDLE = 60_000

# Session states (what its next part may be).
NEW, OPEN, SQUEEZE, DONE = "new", "open", "squeeze", "done"


class _Written:
    """One written part: its session (None for a probe), the model's slot before it and the
    session's bookkeeping before it."""

    def __init__(self, ses, desc, snap, state, kept, outs):
        self.ses = ses
        self.desc = desc
        self.snap = snap
        self.state = state
        self.kept = kept
        self.outs = outs
        self.exp = None


class HceCtxInterleaveCutTest(HceCtxTestBase):
    """Interleaved sessions over shared and distinct slots with seeded cuts."""

    max_cycles = 170_000

    # ---- parts --------------------------------------------------------------------------
    def chunk(self, mode):
        rng = self.env.rng
        bb = qm.BLOCK_BYTES[mode]
        if self.cut_round and rng.random() < 0.5:
            # Parts of one to four blocks, so that the cut often finds them in an engine.
            return rng.randint(bb, 4 * bb)
        r = rng.random()
        if r < 0.25:
            return 0
        if r < 0.4:
            return 1
        if r < 0.75:
            return rng.randint(1, bb)
        if r < 0.92:
            return bb + rng.choice([-1, 0, 1])
        return rng.randint(0, 400)

    def open_session(self, slot):
        env = self.env
        rng = env.rng
        mode = rng.choice(MODES)
        n_str, s_str = self.random_strings(mode)
        ses = self.new_session(slot, rng.randrange(env.cfg.num_queues), mode, n_str=n_str,
                               s_str=s_str)
        ses.state = NEW
        ses.count = 0
        self.sessions.append(ses)
        return ses

    def next_part(self, ses):
        """Write the session's next part into its bookkeeping (not to a ring): returns the
        descriptor and the _Written record, with the session's state advanced."""
        env = self.env
        rng = env.rng
        gen = env.gen
        mode = ses.mode
        bb = qm.BLOCK_BYTES[mode]
        before = (ses.state, len(ses.message), len(ses.out_lens))
        if ses.state == NEW:
            desc = ses.part(gen, qm.OP_INIT, rng.randbytes(self.chunk(mode)))
            ses.state = OPEN
        elif ses.state == OPEN and not self.closing and ses.count < 4 and rng.random() < 0.55:
            desc = ses.part(gen, qm.OP_UPDATE, rng.randbytes(self.chunk(mode)))
        elif ses.state == OPEN:
            msg = rng.randbytes(self.chunk(mode))
            if mode in qm.XOF_MODES:
                keep = not self.closing and rng.random() < 0.4
                desc = ses.part(gen, qm.OP_FINAL, msg, rng.choice([1, rng.randint(1, 200), bb]),
                                flags=KEEP if keep else 0)
                ses.state = SQUEEZE if keep else DONE
            else:
                desc = ses.part(gen, qm.OP_FINAL, msg,
                                rng.choice([0, 0, rng.randint(1, qm.DIGEST_BYTES[mode])]))
                ses.state = DONE
        else:
            keep = not self.closing and rng.random() < 0.5
            desc = ses.part(gen, qm.OP_SQUEEZE, b"", rng.choice([1, rng.randint(1, 300)]),
                            flags=KEEP if keep else 0)
            ses.state = SQUEEZE if keep else DONE
        ses.count += 1
        return desc, _Written(ses, desc, None, *before)

    def write_job(self, q, desc):
        """As the base, with the model's slot kept before the part and the part's allowed
        alternative outcomes set on its expectation."""
        rec = self.by_desc[id(desc)]
        rec.snap = copy.deepcopy(self.model.ctx.slots[desc.ctx_slot])
        exp = super().write_job(q, desc)
        exp.may_abort = id(desc) in self.may_cut
        if rec.ses is None:
            exp.alt_status = (qm.ST_CTX_BUSY,)
        rec.exp = exp
        return exp

    # ---- cuts ---------------------------------------------------------------------------
    async def cut(self, kind, queue):
        env = self.env
        if kind == ABORT:
            await env.csr.write(HceRegs.CTRL, HceRegs.CTRL_ENABLE | HceRegs.CTRL_ABORT)
            return
        await env.csr.qwrite(queue, HceRegs.QCTRL, HceRegs.qctrl_value(enable=False))
        for _ in range(QSTATUS_POLLS):
            if not await env.csr.qread(queue, HceRegs.QSTATUS) & HceRegs.QSTATUS_BUSY:
                break
        else:
            self.fail(f"queue {queue} disabled: QSTATUS.BUSY still 1 after {QSTATUS_POLLS} "
                      f"reads")
        await env.csr.qwrite(queue, HceRegs.QCTRL, HceRegs.qctrl_value())

    # ---- one round ----------------------------------------------------------------------
    async def round(self, kind):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        target = rng.randrange(cfg.num_queues) if kind == QDISABLE else None
        self.cut_round = kind != PLAIN
        self.may_cut = set()
        self.by_desc = {}
        per_ses = []                   # [(queue, [descs])] keeping each session's order
        used = set()
        for slot in self.pool:
            ses = self.current.get(slot)
            if self.closing and (ses is None or ses.state == DONE):
                continue
            if not self.closing and rng.random() < 0.25:
                continue               # idle this round: a probe target
            if ses is None or ses.state == DONE:
                ses = self.current[slot] = self.open_session(slot)
            one = kind == ABORT or ses.queue == target
            descs = []
            while True:
                desc, rec = self.next_part(ses)
                self.by_desc[id(desc)] = rec
                descs.append(desc)
                if one:
                    self.may_cut.add(id(desc))
                    break
                if ses.state == DONE:
                    if self.closing or rng.random() < 0.5:
                        break
                    # A new session on the slot and queue right behind the one that ended.
                    queue = ses.queue
                    ses = self.current[slot] = self.open_session(slot)
                    ses.queue = queue
                    continue
                if not self.closing and (len(descs) >= 4 or rng.random() < 0.35):
                    break
            used.add(slot)
            per_ses.append((ses.queue, descs))
        jobs = {q: [] for q in range(cfg.num_queues)}
        for q in range(cfg.num_queues):
            lists = [list(d) for qq, d in per_ses if qq == q]
            while lists:
                pick = rng.choice(lists)
                jobs[q].append(pick.pop(0))
                if not pick:
                    lists.remove(pick)
        # Probes: two queues at once on each idle slot whose session exists.
        probes = 0
        for slot in self.pool:
            ses = self.current.get(slot)
            if slot in used or ses is None or cfg.num_queues < 2:
                continue
            for q in rng.sample(range(cfg.num_queues), 2):
                desc = env.gen.session_part(qm.OP_UPDATE, ses.mode, slot, b"")
                self.by_desc[id(desc)] = _Written(None, desc, None, None, 0, 0)
                if kind == ABORT or q == target:
                    self.may_cut.add(id(desc))
                pos = rng.randint(0, len(jobs[q]))
                jobs[q].insert(pos, desc)
                probes += 1
        delay = rng.choice([rng.randint(0, 60), rng.randint(0, 400), rng.randint(0, 2000)])
        where = f" q{target}" if target is not None else ""
        print(f"round {len(self.log_rounds)}: {kind}{where}, "
              f"{sum(len(d) for d in jobs.values())} parts, from aclk cycle "
              f"{HceTbClock.cycle()}", flush=True)
        since = self.mon.mark()
        task = cocotb.start_soon(self.submit_all(jobs, max_idle=IDLE))
        if kind != PLAIN:
            await HceClockCycles(env.clk, delay)
            print(f"round {len(self.log_rounds)}: {kind}{where} at aclk cycle "
                  f"{HceTbClock.cycle()} (d={delay})", flush=True)
            await self.cut(kind, target)
        try:
            await task
        except Exception:
            self.engine_view(since)
            raise
        self.settle()
        parts = sum(len(d) for d in jobs.values())
        self.stats[kind] = self.stats.get(kind, 0) + 1
        self.stats["parts"] += parts
        self.stats["probes"] += probes
        self.log_rounds.append(f"{kind}{where} d={delay if kind != PLAIN else '-'} "
                               f"{parts} parts")

    def engine_view(self, since):
        """Print, for the round's parts without a record, the engine headers and statuses the
        pairing monitor saw since the round began (for a hang's report)."""
        for rec in self.by_desc.values():
            exp = rec.exp
            if exp is None or exp.sq_index not in self.model.queues[exp.queue].outstanding:
                continue
            hdr = self.mon.header_of(exp.queue, exp.sq_index, since)
            sts = [st for st in self.mon.statuses[since[1]:]
                   if (st.queue, st.sq_index) == (exp.queue, exp.sq_index)]
            print(f"no record: q{exp.queue}[{exp.sq_index}] opcode {rec.desc.opcode} slot "
                  f"{rec.desc.ctx_slot}: engine header {hdr}, statuses {sts}", flush=True)
        for hdr in self.mon.headers[since[0]:]:
            print(f"  header {hdr}", flush=True)
        for st in self.mon.statuses[since[1]:]:
            print(f"  status {st}", flush=True)

    def settle(self):
        """Put back, in reverse order of writing, the slot of every part that took no effect
        (ST_ABORTED, or a probe's ST_CTX_BUSY), drop it from its session; check the sessions
        that ended."""
        recs = [r for r in self.by_desc.values() if r.exp is not None]
        for rec in reversed(recs):
            status = rec.exp.status
            if status == qm.ST_ABORTED:
                self.stats["aborted"] += 1
            if rec.ses is None:
                if status == qm.ST_CTX_BUSY:
                    self.stats["busy"] += 1
                if status in (qm.ST_ABORTED, qm.ST_CTX_BUSY):
                    self.model.ctx.slots[rec.desc.ctx_slot] = rec.snap
                continue
            if status != qm.ST_ABORTED:
                continue
            ses = rec.ses
            self.model.ctx.slots[rec.desc.ctx_slot] = rec.snap
            ses.parts.remove(rec.desc)
            ses.message = ses.message[:rec.kept]
            ses.out_lens = ses.out_lens[:rec.outs]
            ses.state = rec.state
            # A session opened in this round whose OP_INIT was aborted starts again.
            self.current[rec.desc.ctx_slot] = ses
        missing = [r for r in self.by_desc.values() if r.exp is None]
        if missing:
            self.fail(f"{len(missing)} parts of the round were never written")
        for ses in self.sessions:
            if ses.state == DONE and not getattr(ses, "checked", False):
                ses.checked = True
                res = self.check_session(ses)
                if res:
                    self.stats["checked"] += 1
                elif res is None:
                    self.stats["unchecked"] += 1

    async def seq_body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        await self.prepare(latency=(0, 30), backpressure=0.05, ring_log2=5)
        self.pool = list(range(min(cfg.num_ctx, POOL[cfg.name])))
        self.current = {}
        self.sessions = []
        self.log_rounds = []
        self.stats = {"parts": 0, "probes": 0, "aborted": 0, "busy": 0, "checked": 0,
                      "unchecked": 0}
        self.closing = False
        self.cut_round = False
        n = ROUNDS[cfg.name]
        kinds = [PLAIN, QDISABLE, ABORT] * (n // 3)
        rng.shuffle(kinds)
        for kind in kinds:
            await self.round(kind)
        # Close every open session in plain rounds, so that each one is checked.
        self.closing = True
        for _ in range(4):
            if all(s.state == DONE for s in self.current.values()):
                break
            await self.round(PLAIN)
        open_left = [s for s in self.current.values() if s.state != DONE]
        self.require(not open_left, f"{len(open_left)} sessions still open after the closing "
                     f"rounds")
        st = self.stats
        self.report(f"{self.get_type_name()} ({cfg.name}): {len(self.log_rounds)} rounds "
                    f"({'; '.join(self.log_rounds)}); {len(self.sessions)} sessions on "
                    f"{len(self.pool)} slots, {st['parts']} parts and {st['probes']} probes, "
                    f"{st['aborted']} ST_ABORTED, {st['busy']} probes ST_CTX_BUSY; "
                    f"{st['checked']} session outputs checked against one-shot libraries, "
                    f"{st['unchecked']} with no library; {env.cpl_sb.summary()}")
