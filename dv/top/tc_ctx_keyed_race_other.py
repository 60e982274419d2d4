"""Zeroizations racing one keyed session while a keyed session on another key slot and
another queue runs interleaved with it.

Session A (context slot 0, key slot 0, queue 0) is HMAC-SHA-256 or KMAC256 in turn; each
round loads a new key into key slot 0, opens A, and zeroizes key slot 0 at a random delay
(0 to the calibrated record time of the raced part and 40 cycles more, drawn from the seed)
across A's OP_INIT, OP_UPDATE or OP_FINAL (tc_ctx_keyed_race_base's checks). With each raced
part one part of session B is written and rung on queue 1: B is on context slot 1 and key slot
1, whose key is loaded once and never changed; B's sessions (KMACXOF256 with FLAG_KEEP_CTX and
an OP_SQUEEZE, then HMAC-SHA-512, in turn) run OP_INIT, OP_UPDATE parts and their last parts
across the rounds. Every part of B must end ST_OK, and each B session's output must equal the
one-shot result (openssl, hmac): the zeroization of key slot 0 ends only the users of key
slot 0 (key store microarchitecture, "Zeroization": the users of slot s are the engines whose
user register holds s).
"""

import hce_queue_model as qm
from tc_ctx_keyed_race_base import KEEP, ZEROIZE, HceCtxKeyedRaceBase

A_MODES = (qm.MODE_SHA256, qm.MODE_KMAC256)
A_OPCODES = (qm.OP_INIT, qm.OP_UPDATE, qm.OP_FINAL)
B_MODES = (qm.MODE_KMACXOF256, qm.MODE_SHA512)
B_QUEUE = 1
B_CTX = 1
B_KEY = 1
ROUNDS = {"secure_boot": 8, "datacenter_rot": 4}
B_UPDATES = 2


class HceCtxKeyedRaceOtherTest(HceCtxKeyedRaceBase):
    """A session on another key slot, interleaved with zeroization races, finishes right."""

    max_cycles = 60_000

    async def race_body(self):
        env = self.env
        rng = env.rng
        self.b_key = self.random_key(qm.MODE_KMAC256)
        await self.load_key(B_KEY, self.b_key)
        self.b_ses = None
        self.b_done = []
        self.b_count = 0
        times = {}
        for mode in A_MODES:
            times[mode] = await self.calibrate(mode, A_OPCODES, 0, 0)
        for rnd in range(ROUNDS[env.cfg.name]):
            mode = A_MODES[rnd % len(A_MODES)]
            opcode = rng.choice(A_OPCODES)
            delay = rng.randint(0, times[mode][opcode] + 40)
            await self.key_round(ZEROIZE, mode, opcode, 0, 0, delay, others=self.b_next)
            self.check_sessions(self.b_done)
            self.b_done = []
        while self.b_ses is not None:
            await self.flush({B_QUEUE: [d for _, d in self.b_next()]})
            self.check_sessions(self.b_done)
            self.b_done = []
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {self.b_count} parts of the "
                    f"sessions on key slot {B_KEY} interleaved")

    def b_next(self):
        """The next part of session B, as [(queue, descriptor)]."""
        gen = self.env.gen
        ses = self.b_ses
        if ses is None:
            mode = B_MODES[(self.b_count // (B_UPDATES + 3)) % len(B_MODES)]
            ses = self.keyed_session(B_CTX, B_QUEUE, mode, B_KEY, self.b_key)
            self.b_ses = ses
            desc = ses.part(gen, qm.OP_INIT, *self.part_args(ses, qm.OP_INIT))
        elif len(ses.parts) <= B_UPDATES:
            desc = ses.part(gen, qm.OP_UPDATE, *self.part_args(ses, qm.OP_UPDATE))
        elif ses.parts[-1].opcode == qm.OP_UPDATE:
            xof = ses.mode in qm.XOF_MODES
            desc = ses.part(gen, qm.OP_FINAL, *self.part_args(ses, qm.OP_FINAL, keep=xof))
            if not xof:
                self.b_done.append(ses)
                self.b_ses = None
        else:
            desc = ses.part(gen, qm.OP_SQUEEZE, b"", self.env.rng.randint(137, 272))
            self.b_done.append(ses)
            self.b_ses = None
        self.b_count += 1
        return [(B_QUEUE, desc)]
