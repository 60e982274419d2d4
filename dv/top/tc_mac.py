"""Keyed MACs without a loaded key: every OP_MAC job ends with the empty-slot status.

No key is loaded, so every key slot holds no key (the key store's state out of reset). OP_MAC
jobs in every MAC mode (HMAC with each SHA-2 mode, KMAC128/256, KMACXOF128/256 with random S)
on every queue, mixed with OP_HASH jobs, must each end with ST_KEY_EMPTY, out_bytes 0 and no
output write (programming model, "Descriptor checks": key slot empty is checked by the key
store). The descriptor checks that come first still apply to OP_MAC: a slot number beyond the
configuration's key slots and a KMAC n_len other than 0 are ST_BAD_FIELD, a SHA-3 mode is
ST_BAD_MODE, an HMAC output length above the digest size is ST_BAD_LENGTH; a read error on the
message comes before the key status (ST_RD_SLVERR). The OP_HASH jobs around them finish
correctly.
"""

import hce_queue_model as qm
from hce_test_base import HceBaseTest
from hce_tb_memory import AXI_SLVERR


class HceMacTest(HceBaseTest):
    """OP_MAC with empty key slots."""

    max_cycles = 30_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        gen = env.gen
        rng = env.rng
        await self.setup_queues(sq_log2=4, cq_log2=4)
        jobs = {q: [] for q in range(cfg.num_queues)}
        per_queue = 5 if cfg.num_queues > 2 else 10
        for q in range(cfg.num_queues):
            for _ in range(per_queue):
                mode = rng.choice(qm.MAC_MODES)
                out_len = 0
                if mode in qm.KMAC_MODES:
                    out_len = rng.choice([0, 8, 32, rng.randint(1, 300)])
                elif rng.random() < 0.3:
                    out_len = rng.randint(1, qm.DIGEST_BYTES[mode])
                jobs[q].append(gen.hash_job(mode, rng.randint(0, 1500), out_len,
                                            opcode=qm.OP_MAC, s_len=rng.choice([0, 5, 40]),
                                            key_slot=rng.randrange(cfg.num_keys)))
                jobs[q].append(gen.random_hash_job(qm.HASH_MODES, max_len=1200))
        # Descriptor checks that come before the key store's.
        bad = [gen.hash_job(qm.MODE_SHA256, 10, opcode=qm.OP_MAC, key_slot=cfg.num_keys),
               gen.hash_job(qm.MODE_KMAC256, 20, opcode=qm.OP_MAC, n_len=4, s_len=3),
               gen.hash_job(qm.MODE_SHA3_256, 20, opcode=qm.OP_MAC),
               gen.hash_job(qm.MODE_SHAKE128, 20, opcode=qm.OP_MAC),
               gen.hash_job(qm.MODE_SHA384, 20, out_len=49, opcode=qm.OP_MAC)]
        bad[1].key_slot = 0
        rd_err = gen.hash_job(qm.MODE_SHA512, 300, opcode=qm.OP_MAC)
        env.mem.add_fault(rd_err.src_addr + 100, 1, AXI_SLVERR, False)
        bad.append(rd_err)
        for i, desc in enumerate(bad):
            jobs[i % cfg.num_queues].insert(rng.randint(0, len(jobs[i % cfg.num_queues])),
                                            desc)
        await self.run_traffic(jobs)
        counts = env.cpl_sb.by_status
        n_mac = per_queue * cfg.num_queues
        if counts.get(qm.ST_KEY_EMPTY, 0) != n_mac:
            env.driver.errors.append(f"{self.get_type_name()}: {counts.get(qm.ST_KEY_EMPTY, 0)} "
                                     f"ST_KEY_EMPTY records, expected {n_mac}")
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}")
