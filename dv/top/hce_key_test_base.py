"""Base of the key store tests at the top level: key loads over either path with the
expectations kept in step, and the policy's queue bits in the queue model's predictions.

Every load goes to the queue model (env.model.keys, slot -> (key, policy)) and to the digest
scoreboard (env.digest_sb.keys) once its done report says it took effect; a zeroization removes
the slot from both. The queue model checks a policy's mode bits; this base adds the queue bits
(the key store microarchitecture, "Policy": the job's queue bit 0 is ST_KEY_POLICY), read with
the key model's policy_field().
"""

from cocotb.triggers import RisingEdge

import hce_key_model as km
import hce_queue_model as qm
from hce_key_csr import HceKeyCsr
from hce_test_base import HceBaseTest


class HceKeyTestBase(HceBaseTest):
    """Key loads and zeroizations over the load port or the CSR path."""

    def start_keys(self):
        env = self.env
        env.model.keys = {}
        env.digest_sb.keys = {}
        self.key_csr = HceKeyCsr(env.csr, env.clk)
        model_predict = env.model.predict

        def predict(q, index, desc):
            exp = model_predict(q, index, desc)
            entry = env.model.keys.get(desc.key_slot) if desc.opcode == qm.OP_MAC else None
            if entry is not None and exp.status == qm.ST_OK and \
                    not (km.policy_field(entry[1], "queues") >> q) & 1:
                exp.status = qm.ST_KEY_POLICY
                exp.out_bytes = 0
                exp.output = b""
                exp.write_range = None
                exp.irq = True
            return exp

        env.model.predict = predict

    def random_key(self, length=None):
        rng = self.env.rng
        if length is None:
            length = rng.choice([0, 1, 3, 4, 15, 16, 31, 32, 33, 48, 63, 64,
                                 rng.randint(0, 64)])
        return bytes(rng.getrandbits(8) for _ in range(length))

    def keys_took_effect(self, slot, key, policy):
        stored = policy & km.POLICY_STORED_MASK & \
            ~((0xFF & ~((1 << self.env.cfg.num_queues) - 1)) << 24)
        self.env.model.keys[slot] = (bytes(key), stored)
        self.env.digest_sb.keys[slot] = bytes(key)

    def slot_emptied(self, slot):
        self.env.model.keys.pop(slot, None)
        self.env.digest_sb.keys.pop(slot, None)

    async def load(self, slot, key, policy, via_csr=False, lock=False):
        """Load a slot over one path; returns the refusal reason (0 = taken)."""
        if via_csr:
            reason = await self.key_csr.load(slot, key, policy, lock)
        else:
            reason = await self.env.key.load(slot, key, policy, lock)
        if reason == km.KEY_REF_NONE:
            self.keys_took_effect(slot, key, policy)
        return reason

    async def zeroize(self, slot, via_csr=False):
        if via_csr:
            reason = await self.key_csr.zeroize(slot)
        else:
            reason = await self.env.key.zeroize(slot)
        if reason == km.KEY_REF_NONE:
            self.slot_emptied(slot)
        return reason

    def expect(self, what, got, exp):
        if got != exp:
            self.env.driver.errors.append(f"{self.get_type_name()}: {what}: {got}, expected {exp}")

    def mac_desc(self, mode, slot, msg_len=None, out_len=None):
        """An OP_MAC descriptor in `mode` with key `slot`, random message, S and length."""
        env = self.env
        rng = env.rng
        if msg_len is None:
            msg_len = rng.choice([0, 1, 55, 56, 64, 111, 112, 128, 135, 136, rng.randint(0, 1500)])
        if out_len is None:
            out_len = 0
            if mode in qm.KMAC_MODES:
                out_len = rng.choice([0, 1, 8, 32, 64, 136, 137, rng.randint(1, 300)])
            elif rng.random() < 0.3:
                out_len = rng.randint(1, qm.DIGEST_BYTES[mode])
        s_len = rng.choice([0, 5, 40]) if mode in qm.KMAC_MODES else None
        return env.gen.hash_job(mode, msg_len, out_len, opcode=qm.OP_MAC, s_len=s_len,
                                key_slot=slot)

    async def wait_key_ready(self, max_cycles=5000):
        """Wait for key_ready_o after a reset (the key store's zero fill); an error if it
        stays low."""
        env = self.env
        for _ in range(max_cycles):
            await RisingEdge(env.clk)
            if int(env.dut.key_ready_o.value):
                return
        env.driver.errors.append(f"{self.get_type_name()}: key_ready_o low after the reset")
