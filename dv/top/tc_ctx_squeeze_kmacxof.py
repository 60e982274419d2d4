"""KMACXOF sessions saved after a partial squeeze and squeezed further, against one long
KMACXOF output.

The run of tc_ctx_squeeze (OP_FINAL with FLAG_KEEP_CTX, then OP_SQUEEZE parts ending inside,
at the end of, one past and across rate blocks, a last OP_SQUEEZE without the flag) over
KMACXOF128 and KMACXOF256 sessions bound to key slots (programming model, "Multi-part
sessions": OP_INIT of a KMAC mode takes its key from key slot `key`; KMACXOF uses L = 0, so
its output is one stream cut at the parts' places). Keys of 4 to 64 bytes are loaded over the
key port into every slot with a policy that allows every KMAC mode on every queue; S is
random. The joined pieces must equal one long KMACXOF output of the openssl command line
(`openssl mac` with xof:1).
"""

import hce_queue_model as qm
from tc_ctx_base import POLICY_ALL
from tc_ctx_squeeze import HceCtxSqueezeTest


class HceCtxSqueezeKmacxofTest(HceCtxSqueezeTest):
    """Squeeze continuation of keyed XOF sessions."""

    modes = (qm.MODE_KMACXOF128, qm.MODE_KMACXOF256)

    async def make_keys(self):
        env = self.env
        keys = {}
        for slot in range(env.cfg.num_keys):
            keys[slot] = env.rng.randbytes(env.rng.randint(4, 64))
            await env.key.load(slot, keys[slot], POLICY_ALL)
            self.model.ctx.keys.load(slot, keys[slot], POLICY_ALL)
        return keys

    def session_kwargs(self, mode, index, keys):
        _, s_str = self.random_strings(mode)
        slot = index % len(keys)
        return {"s_str": s_str, "key_slot": slot, "key": keys[slot]}
