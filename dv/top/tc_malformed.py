"""Malformed descriptors end with their status code and never hang the queue.

Undefined opcodes and opcodes not built in this release (ST_BAD_OPCODE), session parts on
slots that hold no session (ST_CTX_INVALID, ST_BAD_MODE), undefined modes and
modes not allowed with OP_HASH (ST_BAD_MODE), reserved byte 4, reserved flag bits and reserved
bytes 44..63 of a customization mode (ST_BAD_FIELD), output lengths above the digest size of a
fixed-output mode (ST_BAD_LENGTH), and descriptors that fail several checks (the first check in
the programming model's order gives the status), mixed with good descriptors on the same queue;
none of the bad ones may write any output (the memory model records a write outside a permitted
buffer as an error).
"""

import hce_queue_model as qm
from hce_test_base import HceBaseTest

BAD_OPCODES = (0x09, 0x0A, 0x3C, 0x7F, 0x80, 0xFF)
BAD_MODES = (0x06, 0x07, 0x14, 0x1F, 0x80, 0xFF)
NOT_BUILT_OPCODES = (qm.OP_CHAIN, qm.OP_TREE)
# Parts of sessions on slots that hold none (no OP_INIT is ever sent here): ST_CTX_INVALID, or
# ST_BAD_MODE for OP_SQUEEZE of a mode that is not an XOF (programming model, "Multi-part
# sessions"); the queue model predicts each from the context model.
BAD_PARTS = ((qm.OP_UPDATE, qm.MODE_SHA256), (qm.OP_FINAL, qm.MODE_SHA3_256),
             (qm.OP_SQUEEZE, qm.MODE_SHAKE128), (qm.OP_SQUEEZE, qm.MODE_SHA256))


class HceMalformedTest(HceBaseTest):
    """Bad opcode, bad mode, bad length."""

    max_cycles = 34_000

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
        # Opcodes defined but not built in this release (chain, tree).
        for op in NOT_BUILT_OPCODES:
            bad.append(gen.hash_job(qm.MODE_SHA256, env.rng.randint(0, 100), opcode=op))
        for op, mode in BAD_PARTS:
            bad.append(gen.session_part(op, mode, env.rng.randrange(cfg.num_ctx),
                                        env.rng.randbytes(env.rng.randint(0, 100)), 0, 0, 0))
        # Reserved fields: byte 4, flag bits 7:4, bytes 44..63 of a customization mode.
        for value in (0x01, 0x80):
            d = gen.hash_job(env.rng.choice(qm.HASH_MODES), env.rng.randint(0, 100))
            d.rsvd4 = value
            bad.append(d)
        for bit in range(4, 8):
            bad.append(gen.hash_job(env.rng.choice(qm.HASH_MODES), env.rng.randint(0, 100),
                                    flags=1 << bit))
        for pos in (0, 19):
            d = gen.hash_job(env.rng.choice(qm.CSHAKE_MODES), env.rng.randint(0, 100))
            tail = bytearray(20)
            tail[pos] = 0x01
            d.spec_tail = bytes(tail)
            bad.append(d)
        # Check order: the first failing check gives the status.
        d = gen.hash_job(qm.MODE_SHA256, 10, flags=0x10)
        d.mode = 0x06                      # ST_BAD_MODE before the reserved flag
        bad.append(d)
        d = gen.hash_job(qm.MODE_SHA3_256, 10, out_len=40)
        d.rsvd4 = 0x5A                     # ST_BAD_FIELD before ST_BAD_LENGTH
        bad.append(d)
        bad.append(gen.hash_job(qm.MODE_SHA256, 10, opcode=qm.OP_TREE, flags=0xF0))
        good = [gen.random_hash_job(qm.HASH_MODES, max_len=600) for _ in range(len(bad))]
        mixed = bad + good
        env.rng.shuffle(mixed)
        jobs = {q: mixed[q::cfg.num_queues] for q in range(cfg.num_queues)}
        await self.run_traffic(jobs, max_batch=5, max_gap=20)
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}")
