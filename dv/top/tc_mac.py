"""Keyed MACs: HMAC-SHA2 and KMAC/KMACXOF with keys loaded over the sideband key port.

Keys of random length (1 to 64 bytes) are loaded into several slots through the key port, with
a policy word that allows every mode, then OP_MAC jobs run on every queue: HMAC with each SHA-2
mode (FIPS 198-1), KMAC128/256 and KMACXOF128/256 (NIST SP 800-185 section 4) with N = "KMAC"
and random S, random messages and output lengths. Outputs are checked against cryptography's
HMAC and pycryptodome's KMAC where those apply, and against the hash model everywhere. A slot
number beyond the configuration's key slots ends with ST_BAD_FIELD.
"""

import hce_queue_model as qm
from hce_test_base import HceBaseTest

POLICY_ALL = 0xFFFF_FFFF


class HceMacTest(HceBaseTest):
    """OP_MAC with keys from the key port."""

    max_cycles = 400_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        gen = env.gen
        slots = list(range(min(cfg.num_keys, 4)))
        keys = {}
        for slot in slots:
            key = env.rng.randbytes(env.rng.choice([1, 4, 16, 32, env.rng.randint(1, 64), 64]))
            await env.key.load(slot, key, POLICY_ALL)
            keys[slot] = (key, POLICY_ALL)
        env.model.keys = keys
        env.model.supported_opcodes.add(qm.OP_MAC)
        env.digest_sb.keys = {slot: k for slot, (k, _) in keys.items()}
        await self.setup_queues(sq_log2=4, cq_log2=4)
        jobs = {q: [] for q in range(cfg.num_queues)}
        per_queue = 6 if cfg.num_queues > 2 else 12
        for q in range(cfg.num_queues):
            for _ in range(per_queue):
                mode = env.rng.choice(qm.MAC_MODES)
                slot = env.rng.choice(slots)
                out_len = 0
                if mode in qm.KMAC_MODES:
                    out_len = env.rng.choice([0, 8, 32, env.rng.randint(1, 300)])
                desc = gen.hash_job(mode, env.rng.randint(0, 1500), out_len, opcode=qm.OP_MAC,
                                    n_len=4, s_len=env.rng.choice([0, 5, 40]), key_slot=slot)
                if mode in qm.KMAC_MODES:
                    env.mem.write(desc.cust_addr, b"KMAC")
                jobs[q].append(desc)
        jobs[0].append(gen.hash_job(qm.MODE_SHA256, 10, opcode=qm.OP_MAC,
                                    key_slot=cfg.num_keys))
        await self.run_traffic(jobs)
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}, "
                    f"{env.digest_sb.checked} outputs checked against the libraries")
