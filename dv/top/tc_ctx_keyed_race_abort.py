"""CTRL.ABORT swept across the parts of keyed sessions, then sessions and MAC jobs with another
key on every core.

The sweep of tc_ctx_keyed_race_base with CTRL.ABORT in place of a key operation, over an
HMAC-SHA-256 session's OP_INIT, OP_UPDATE and OP_FINAL, a KMAC256 session's OP_INIT and OP_FINAL
and a KMACXOF256 session's OP_SQUEEZE across a rate block (each round a new session on context
slot 0, bound to key slot 0, queue 0). A raced part ends ST_ABORTED (its output buffer untouched
or a prefix of its output followed by zeros, the slot as it was: the same part is then run again
and must end ST_OK) or ST_OK with its whole effect; the session then runs to its end and its
output must equal the one-shot result with the key of slot 0, which shows that the abort left
the key slot loaded. After each round, with nothing else in flight, one OP_MAC job per core and
one more (HMAC-SHA-256 and KMAC256 in turn) with the key of slot 1 and a new HMAC-SHA-256
session on context slot 1 bound to key slot 1 are written together: on an idle block the
dispatcher gives each core a job, the aborted core among them (the only core at Secure-boot),
and their outputs must match the standard library's hmac and the openssl command line, so that
no key-dependent state of the aborted part reaches them (after every round whose part ended
ST_ABORTED and after the last round of each part's sweep). KEY_SLOT_VALID must show key slot 0
loaded after every round. At the end a zeroization of key slot 0 must report within 20,000 aclk
cycles (no user left behind).
"""

import hce_key_model as km
import hce_queue_model as qm
from tc_ctx_keyed_race_base import (ABORT, KEEP, KEY_OP_CYCLES, MODE_TEXT, OP_NAMES, QUEUE,
                                    SHORT_IDLE, ZEROIZE, HceCtxKeyedRaceBase)

SWEEPS = ((qm.MODE_SHA256, (qm.OP_INIT, qm.OP_UPDATE, qm.OP_FINAL)),
          (qm.MODE_KMAC256, (qm.OP_INIT, qm.OP_FINAL)),
          (qm.MODE_KMACXOF256, (qm.OP_SQUEEZE,)))
RACED_KEY = 0
OTHER_KEY = 1
OTHER_CTX = 1
MAC_MODES = (qm.MODE_SHA256, qm.MODE_KMAC256)


class HceCtxKeyedRaceAbortTest(HceCtxKeyedRaceBase):
    """CTRL.ABORT across keyed parts; no key-dependent state leaks into the jobs after it."""

    max_cycles = 80_000
    POINTS = {"secure_boot": 2, "datacenter_rot": 1}

    async def race_body(self):
        env = self.env
        await self.load_key(OTHER_KEY, self.random_key(qm.MODE_SHA256))
        for mode, opcodes in SWEEPS:
            times = await self.calibrate(mode, opcodes, 0, RACED_KEY)
            for opcode in opcodes:
                delays = self.delays(times[opcode])
                for k, delay in enumerate(delays):
                    await self.abort_round(mode, opcode, delay, last=k == len(delays) - 1)
        reason, _, path = await self.key_op(ZEROIZE, RACED_KEY)
        self.require(reason == 0, f"zeroization of key slot {RACED_KEY} after the aborts over "
                     f"the {path}: refused with reason {reason}")
        self.apply_key_op(ZEROIZE, RACED_KEY)
        self.report(f"{self.get_type_name()} ({env.cfg.name}): key slot {RACED_KEY} zeroized "
                    f"after the aborts within {KEY_OP_CYCLES} aclk cycles")

    async def abort_round(self, mode, opcode, delay, last):
        env = self.env
        gen = env.gen
        ses = self.keyed_session(0, QUEUE, mode, RACED_KEY, self.model.keys[RACED_KEY][0])
        keep = opcode == qm.OP_SQUEEZE
        await self.flush({QUEUE: self.opening(ses, opcode, keep)})
        args = self.part_args(ses, opcode)
        status, _, _ = await self.race(ses, opcode, *args, delay=delay, action=ABORT)
        if status == qm.ST_ABORTED:
            again, _, _ = await self.race(ses, opcode, *args)
            self.require(again == qm.ST_OK, f"{MODE_TEXT[mode]} {OP_NAMES[opcode]} run again "
                         f"after ST_ABORTED: {qm.STATUS_NAMES.get(again, again)}")
        rest = []
        if self.session_open(ses):
            if ses.parts[-1].opcode in (qm.OP_INIT, qm.OP_UPDATE):
                rest.append(ses.part(gen, qm.OP_FINAL, *self.part_args(ses, qm.OP_FINAL)))
            elif ses.parts[-1].flags & KEEP:
                rest.append(ses.part(gen, qm.OP_SQUEEZE, b"", 40))
        await self.flush({QUEUE: rest})
        self.check_sessions([ses])
        valid = await env.csr.read(km.KEY_SLOT_VALID)
        self.require(valid >> RACED_KEY & 1, f"{MODE_TEXT[mode]} {OP_NAMES[opcode]} aborted at "
                     f"d={delay}: KEY_SLOT_VALID 0x{valid:x} after the abort, key slot "
                     f"{RACED_KEY} empty")
        if status == qm.ST_ABORTED or last:
            await self.other_key_jobs()

    async def other_key_jobs(self):
        """One OP_MAC per core and one more, and a two-part HMAC-SHA-256 session, all with
        the key of OTHER_KEY."""
        env = self.env
        gen = env.gen
        rng = env.rng
        key = self.model.keys[OTHER_KEY][0]
        jobs = []
        for k in range(env.cfg.num_cores + 1):
            mode = MAC_MODES[k % len(MAC_MODES)]
            jobs.append(self.mac_desc(mode, rng.randint(0, 300)))
        ses = self.keyed_session(OTHER_CTX, QUEUE, qm.MODE_SHA256, OTHER_KEY, key)
        jobs.insert(1, ses.part(gen, qm.OP_INIT, *self.part_args(ses, qm.OP_INIT)))
        jobs.append(ses.part(gen, qm.OP_FINAL, *self.part_args(ses, qm.OP_FINAL)))
        await self.submit_all({QUEUE: jobs}, max_idle=SHORT_IDLE)
        self.check_sessions([ses])

    def mac_desc(self, mode, msg_len):
        s_len = 16 if mode in qm.KMAC_MODES else None
        return self.env.gen.hash_job(mode, msg_len, 32 if mode in qm.KMAC_MODES else 0,
                                     opcode=qm.OP_MAC, s_len=s_len, key_slot=OTHER_KEY)
