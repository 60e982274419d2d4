"""Keyed sessions: HMAC with every SHA-2 mode, KMAC and KMACXOF, and the key-change rule.

Keys of 1 to 64 bytes are loaded over the key port into every key slot with a policy that
allows every HMAC and KMAC mode on every queue (doc/keys.rst, "Policy"). Then the same
interleaved run as tc_ctx_random over the keyed modes: HMAC-SHA-224 to HMAC-SHA-512/256
(OP_INIT with FLAG_HMAC and a SHA-2 mode), KMAC128/256 and KMACXOF128/256 with random S,
each session bound to a key slot; results against the standard library's hmac and the openssl
command line (tc_ctx_base), records and outputs against the context model.

Then the key-change rule (programming model, "Multi-part sessions", C3): a session whose key
slot is loaded again after its OP_INIT ends with ST_KEY_CHANGED at its next part and its slot
is empty afterwards (a further OP_UPDATE gets ST_CTX_INVALID); a session on another key slot
is not affected. The key store is needed: where it is absent the key load does not complete
and the test fails.
"""

import hce_queue_model as qm
from tc_ctx_base import POLICY_ALL
from tc_ctx_random import HceCtxRandomTest

KEYED_MODES = qm.SHA2_MODES + qm.KMAC_MODES


class HceCtxKeyedTest(HceCtxRandomTest):
    """Interleaved HMAC, KMAC and KMACXOF sessions; ST_KEY_CHANGED."""

    max_cycles = 150_000
    modes = KEYED_MODES

    async def load_key(self, slot, key):
        env = self.env
        await env.key.load(slot, key, POLICY_ALL)
        self.model.ctx.keys.load(slot, key, POLICY_ALL)

    async def make_keys(self):
        env = self.env
        keys = {}
        for slot in range(env.cfg.num_keys):
            key = env.rng.randbytes(env.rng.choice([1, 4, 16, 32, env.rng.randint(1, 64), 64]))
            await self.load_key(slot, key)
            keys[slot] = key
        return keys

    def session_kwargs(self, mode, index, keys):
        n_str, s_str = self.random_strings(mode)
        slot = index % len(keys)
        return {"n_str": n_str, "s_str": s_str, "key_slot": slot, "key": keys[slot],
                "hmac_session": mode in qm.SHA2_MODES}

    async def seq_body(self):
        await super().seq_body()
        await self.key_change()

    async def key_change(self):
        env = self.env
        cfg = env.cfg
        gen = env.gen
        rng = env.rng
        keys = {slot: rng.randbytes(32) for slot in range(min(2, cfg.num_keys))}
        for slot, key in keys.items():
            await self.load_key(slot, key)
        changed = self.new_session(0, 0, qm.MODE_SHA256, key_slot=0, key=keys[0],
                                   hmac_session=True)
        other_slot = 1 % cfg.num_keys
        other = self.new_session(1 % cfg.num_ctx, 1 % cfg.num_queues, qm.MODE_KMAC256,
                                 key_slot=other_slot, key=keys[other_slot], s_str=b"S")
        for ses in (changed, other):
            ses.part(gen, qm.OP_INIT, rng.randbytes(100))
        await self.submit_all({changed.queue: [changed.parts[0]]})
        await self.submit_all({other.queue: [other.parts[0]]})
        if other_slot != 0:
            await self.load_key(0, rng.randbytes(32))
        upd = changed.part(gen, qm.OP_UPDATE, rng.randbytes(10))
        again = changed.part(gen, qm.OP_UPDATE, rng.randbytes(10))
        other.part(gen, qm.OP_UPDATE, rng.randbytes(300))
        other.part(gen, qm.OP_FINAL, rng.randbytes(5), 48)
        _, exps = await self.submit_all({changed.queue: [upd, again]})
        if other_slot != 0:
            self.require(exps[0].status == qm.ST_KEY_CHANGED and
                         exps[1].status == qm.ST_CTX_INVALID,
                         f"the model gives {qm.STATUS_NAMES[exps[0].status]} and "
                         f"{qm.STATUS_NAMES[exps[1].status]} after the key reload, the "
                         f"specification ST_KEY_CHANGED and ST_CTX_INVALID")
        await self.submit_all({other.queue: other.parts[1:]})
        self.check_sessions([other])
        self.report(f"{self.get_type_name()} ({cfg.name}): key change: "
                    f"{env.cpl_sb.summary()}")
