"""Round shapes of the session-part cut sweeps (tc_ctx_cut_sweep_base): the parts that set a
slot up, the timed part, and the parts that read the slot after it.

Each method returns a round function for HceCtxCutSweepBase.sweep() (the init and chained
shapes also a close function). Each round but those two shapes' opens a new session, so that
every timed part follows the same parts and has the same timing (a part that follows an
aborted one restores its slot, one that follows its session's part on the same core may not).
Sessions stay on one slot and queue 0. After a timed part that ended ST_OK the parts that
follow continue the session it moved on; after one that ended ST_ABORTED they continue the
session as it was before it (programming model, "What a failed part does to
the slot"); a probe part whose record must be ST_CTX_INVALID checks that the slot is in the
state the status says (empty after an OP_CLEAR or an OP_FINAL or OP_SQUEEZE without
FLAG_KEEP_CTX; absorbing after an aborted OP_FINAL; "Multi-part checks", C2).

Shapes with a core pass (the timed part absorbs a whole block or crosses a rate block):

* final_keep: OP_INIT; timed OP_FINAL with FLAG_KEEP_CTX; then OP_SQUEEZE (after ST_OK), or
  an OP_SQUEEZE probe, the OP_FINAL again and the OP_SQUEEZE (after ST_ABORTED).
* final: OP_INIT; timed OP_FINAL; then an OP_UPDATE probe (ST_OK: the slot is empty), or the
  OP_FINAL again (ST_ABORTED).
* init: the slot holds a session in the squeeze state; timed OP_INIT of a new session; then
  the new session's OP_FINAL with FLAG_KEEP_CTX (ST_OK), or an OP_SQUEEZE with FLAG_KEEP_CTX
  of the old one (ST_ABORTED); the one that holds the slot is the old session of the next
  round.
* update: OP_INIT that leaves a partial block; timed OP_UPDATE of one rate block; then the
  session's OP_FINAL.
* squeeze_keep: OP_INIT and OP_FINAL with FLAG_KEEP_CTX; timed OP_SQUEEZE with FLAG_KEEP_CTX
  of one rate block; then an OP_SQUEEZE without it.
* update_chain (chained): one session over several rounds, a timed OP_UPDATE each, closed
  by its OP_FINAL.
* squeeze: OP_INIT and OP_FINAL with FLAG_KEEP_CTX; timed OP_SQUEEZE without FLAG_KEEP_CTX of
  one rate block; then an OP_SQUEEZE probe (ST_OK) or the OP_SQUEEZE (ST_ABORTED).

Shapes with no core pass, each followed by one one-shot job per core and one more (of other
modes) and further parts of the session (`shots`):

* update_nb: OP_INIT that leaves a partial block; timed OP_UPDATE that does not fill it; then
  an OP_UPDATE and an OP_FINAL.
* init_nb: the slot holds an absorbing session; timed OP_INIT of less than a block; then an
  OP_UPDATE and an OP_FINAL of whichever session holds the slot.
* squeeze_nb: OP_INIT and OP_FINAL with FLAG_KEEP_CTX of 40 bytes; timed OP_SQUEEZE of 50
  bytes, within the rate block, with or without FLAG_KEEP_CTX; then the next OP_SQUEEZE (or
  its probe, after an ST_OK part without the flag).
* clear: OP_INIT and OP_FINAL with FLAG_KEEP_CTX; timed OP_CLEAR; then an OP_SQUEEZE probe
  (ST_OK: the slot is empty) or the OP_SQUEEZE (ST_ABORTED: the session is untouched).
"""

import hce_queue_model as qm
from tc_ctx_cut_sweep_base import KEEP, QUEUE, HceCtxCutSweepBase

SQZ_LEN = 64                   # bytes of the closing OP_SQUEEZE parts


class HceCtxCutRounds(HceCtxCutSweepBase):
    """The round shapes."""

    def _new(self, slot, mode, strings=(b"", b"")):
        return self.new_session(slot, QUEUE, mode, n_str=strings[0], s_str=strings[1])

    def _bytes(self, length):
        return self.env.rng.randbytes(length)

    # ---- shapes with a core pass ------------------------------------------------------------
    def final_keep(self, slot, mode, init_len, msg_len, out_len, strings=(b"", b"")):
        gen = self.env.gen

        async def run(delay, how):
            ses = self._new(slot, mode, strings)
            await self.flush([ses.part(gen, qm.OP_INIT, self._bytes(init_len))])
            msg = self._bytes(msg_len)
            status, rel = await self.timed(ses, qm.OP_FINAL, msg, out_len, KEEP, delay, how)
            if status != qm.ST_OK:
                self.pending += [self.probe(ses, qm.OP_SQUEEZE, SQZ_LEN),
                                 ses.part(gen, qm.OP_FINAL, msg, out_len, KEEP)]
            self.pending.append(ses.part(gen, qm.OP_SQUEEZE, b"", SQZ_LEN))
            self.to_check.append(ses)
            return status, rel
        return run

    def final(self, slot, mode, init_len, msg_len):
        gen = self.env.gen

        async def run(delay, how):
            ses = self._new(slot, mode)
            await self.flush([ses.part(gen, qm.OP_INIT, self._bytes(init_len))])
            msg = self._bytes(msg_len)
            status, rel = await self.timed(ses, qm.OP_FINAL, msg, 0, 0, delay, how)
            if status == qm.ST_OK:
                self.pending.append(self.probe(ses, qm.OP_UPDATE))
            else:
                self.pending.append(ses.part(gen, qm.OP_FINAL, msg))
            self.to_check.append(ses)
            return status, rel
        return run

    def init(self, slot, mode, init_len, out_len):
        gen = self.env.gen
        held = []

        async def run(delay, how):
            if not held:
                old = self._new(slot, mode)
                self.pending += [old.part(gen, qm.OP_INIT, self._bytes(init_len)),
                                 old.part(gen, qm.OP_FINAL, b"", out_len, KEEP)]
                self.to_check.append(old)
                held.append(old)
            await self.flush()
            ses = self._new(slot, mode)
            status, rel = await self.timed(ses, qm.OP_INIT, self._bytes(init_len), 0, 0, delay,
                                           how)
            if status == qm.ST_OK:
                self.pending.append(ses.part(gen, qm.OP_FINAL, b"", out_len, KEEP))
                held[0] = ses
            else:
                self.pending.append(held[0].part(gen, qm.OP_SQUEEZE, b"", out_len, KEEP))
            self.to_check.append(held[0])
            return status, rel

        def close():
            self.pending.append(held[0].part(gen, qm.OP_SQUEEZE, b"", SQZ_LEN))
            self.to_check.append(held[0])
        return run, close

    def _plain(self, slot, mode, opening, timed, closing):
        """A new session each round: opening(ses) gives the parts that set it up, timed() the
        timed part's (opcode, msg, out_len, flags), closing(ses) the part that ends it."""

        async def run(delay, how):
            ses = self._new(slot, mode)
            await self.flush(opening(ses))
            status, rel = await self.timed(ses, *timed(), delay=delay, how=how)
            self.pending.append(closing(ses))
            self.to_check.append(ses)
            return status, rel
        return run

    def chained(self, slot, mode, rounds, opening, timed, closing):
        """One session over `rounds` rounds (shape update_chain): opening(ses) gives the parts
        that set it up, timed() each round's timed part, closing(ses) the part that ends it.
        The timed parts of a session follow each other, so one that follows an aborted one
        restores the slot again at once."""
        held = []

        def close():
            if held:
                self.pending.append(closing(held[0]))
                self.to_check.append(held.pop())

        async def run(delay, how):
            if self.round_no % rounds == 0 or not held:
                close()
                held.append(self._new(slot, mode))
                self.pending += opening(held[0])
            await self.flush()
            return await self.timed(held[0], *timed(), delay=delay, how=how)
        return run, close

    def update(self, slot, mode, partial):
        gen = self.env.gen
        rate = qm.BLOCK_BYTES[mode]
        return self._plain(
            slot, mode,
            lambda ses: [ses.part(gen, qm.OP_INIT, self._bytes(rate + partial))],
            lambda: (qm.OP_UPDATE, self._bytes(rate), 0, 0),
            lambda ses: ses.part(gen, qm.OP_FINAL))

    def squeeze_keep(self, slot, mode, pos):
        gen = self.env.gen
        rate = qm.BLOCK_BYTES[mode]
        return self._plain(
            slot, mode,
            lambda ses: [ses.part(gen, qm.OP_INIT, self._bytes(rate // 2)),
                         ses.part(gen, qm.OP_FINAL, b"", pos, KEEP)],
            lambda: (qm.OP_SQUEEZE, b"", rate, KEEP),
            lambda ses: ses.part(gen, qm.OP_SQUEEZE, b"", SQZ_LEN))

    def squeeze(self, slot, mode, pos, out_len, keep=False, shots=False):
        """The shape `squeeze` (out_len crosses the rate block) and `squeeze_nb` (it does
        not)."""
        gen = self.env.gen
        flags = KEEP if keep else 0

        async def run(delay, how):
            ses = self._new(slot, mode)
            init_len = self.env.rng.randint(0, 300)
            await self.flush([ses.part(gen, qm.OP_INIT, self._bytes(init_len)),
                              ses.part(gen, qm.OP_FINAL, b"", pos, KEEP)])
            status, rel = await self.timed(ses, qm.OP_SQUEEZE, b"", out_len, flags, delay, how)
            if shots:
                self.pending += self.one_shots(ses.mode)
            self._next_squeeze(ses, status == qm.ST_OK and not keep)
            return status, rel
        return run

    def clear(self, slot, mode, init_len, msg_len, out_len):
        gen = self.env.gen

        async def run(delay, how):
            ses = self._new(slot, mode)
            await self.flush([ses.part(gen, qm.OP_INIT, self._bytes(init_len)),
                              ses.part(gen, qm.OP_FINAL, self._bytes(msg_len), out_len, KEEP)])
            status, rel = await self.timed(ses, qm.OP_CLEAR, b"", 0, 0, delay, how)
            self._next_squeeze(ses, status == qm.ST_OK)
            return status, rel
        return run

    def _next_squeeze(self, ses, ended):
        """The OP_SQUEEZE after the timed part: a probe where the session has ended (its record
        must be ST_CTX_INVALID), else the session's next output."""
        if ended:
            self.pending.append(self.probe(ses, qm.OP_SQUEEZE, SQZ_LEN))
        else:
            self.pending.append(ses.part(self.env.gen, qm.OP_SQUEEZE, b"", SQZ_LEN))
        self.to_check.append(ses)

    # ---- shapes with no core pass -----------------------------------------------------------
    def _further(self, ses, shots, out_len):
        """One-shot jobs (if shots), then an OP_UPDATE and an OP_FINAL of ses."""
        gen = self.env.gen
        rng = self.env.rng
        if shots:
            self.pending += self.one_shots(ses.mode)
        self.pending += [ses.part(gen, qm.OP_UPDATE, self._bytes(rng.randint(0, 300))),
                         ses.part(gen, qm.OP_FINAL, self._bytes(5), out_len)]
        self.to_check.append(ses)

    def update_nb(self, slot, mode, init_len, upd_len, out_len, shots):
        gen = self.env.gen

        async def run(delay, how):
            ses = self._new(slot, mode)
            await self.flush([ses.part(gen, qm.OP_INIT, self._bytes(init_len))])
            status, rel = await self.timed(ses, qm.OP_UPDATE, self._bytes(upd_len), 0, 0, delay,
                                           how)
            self._further(ses, shots, out_len)
            return status, rel
        return run

    def init_nb(self, slot, mode, init_len, out_len, shots):
        gen = self.env.gen
        rng = self.env.rng

        async def run(delay, how):
            old = self._new(slot, mode)
            await self.flush([old.part(gen, qm.OP_INIT, self._bytes(rng.randint(0, 300)))])
            ses = self._new(slot, mode)
            status, rel = await self.timed(ses, qm.OP_INIT, self._bytes(init_len), 0, 0, delay,
                                           how)
            self._further(ses if status == qm.ST_OK else old, shots, out_len)
            return status, rel
        return run
