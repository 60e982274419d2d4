"""Malformed descriptors end with their status code and never hang the queue.

Undefined opcodes (ST_BAD_OPCODE), undefined modes and modes not allowed with OP_HASH
(ST_BAD_MODE), output lengths above the digest size of a fixed-output mode (ST_BAD_LENGTH),
mixed with good descriptors on the same queue; none of the bad ones may write any output (the
memory model records a write outside a permitted buffer as an error).
"""

import hce_queue_model as qm
from hce_test_base import HceBaseTest

BAD_OPCODES = (0x09, 0x0A, 0x3C, 0x7F, 0x80, 0xFF)
BAD_MODES = (0x06, 0x07, 0x14, 0x1F, 0x80, 0xFF)


class HceMalformedTest(HceBaseTest):
    """Bad opcode, bad mode, bad length."""

    max_cycles = 200_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        gen = env.gen
        await self.setup_queues(sq_log2=4, cq_log2=4)
        bad = []
        for op in BAD_OPCODES:
            bad.append(gen.hash_job(qm.MODE_SHA256, env.rng.randint(0, 300), opcode=op))
        for mode in BAD_MODES:
            d = gen.hash_job(qm.MODE_SHA256, env.rng.randint(0, 300))
            d.mode = mode
            bad.append(d)
        for mode in qm.KMAC_MODES:
            d = gen.hash_job(mode, env.rng.randint(0, 100))
            bad.append(d)
        for mode in qm.SHA2_MODES + qm.SHA3_MODES:
            bad.append(gen.hash_job(mode, env.rng.randint(0, 300),
                                    out_len=qm.DIGEST_BYTES[mode] + env.rng.choice([1, 100])))
        good = [gen.random_hash_job(qm.HASH_MODES, max_len=600) for _ in range(len(bad))]
        mixed = bad + good
        env.rng.shuffle(mixed)
        jobs = {q: mixed[q::cfg.num_queues] for q in range(cfg.num_queues)}
        await self.run_traffic(jobs, max_batch=5, max_gap=20)
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}")
