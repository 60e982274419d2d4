"""Every bad-input status of chain jobs: the status and no output (tree jobs: tc_tree_bad).

Each case edits one field of a chain or tree job that passes (programming model,
"Descriptor checks" 4, 5 and 8, and "Chain and tree checks" S1 to S4); the status the
specification gives is typed in each case and must also be the sequencer model's. The jobs
run mixed with good jobs of the same kind on every queue. A failing job must write nothing:
neither its output buffer nor its spill area is writable, so any write there is a stray
write, and its record must have out_bytes 0.
"""

import copy

import hce_queue_model as qm
import hce_seq_model as sm
from tc_chain_base import HceSeqTestBase

BAD_FIELD = qm.ST_BAD_FIELD
BAD_LENGTH = qm.ST_BAD_LENGTH

# (name, edits of the descriptor or its view, status). The good chain: SHA-256, n = 16,
# 40-byte template after a prefix block, counter of 4 bytes at 18, chain index of 4 bytes at
# 14, chain value at 22, 15 steps. The good tree: SHA-256, n = 32, 4,096 leaves, 86-byte
# template, children at 22 and 54, height at 14 and index at 18 (4 bytes each).
CHAIN_BAD = [
    ("mode SHA-224", {"mode": qm.MODE_SHA224}, qm.ST_BAD_MODE),
    ("mode SHA3-256", {"mode": qm.MODE_SHA3_256}, qm.ST_BAD_MODE),
    ("mode SHAKE128", {"mode": qm.MODE_SHAKE128}, qm.ST_BAD_MODE),
    ("reserved byte 4", {"rsvd4": 1}, BAD_FIELD),
    ("reserved flag bit 4", {"flags": 0x10}, BAD_FIELD),
    ("reserved flag bit 7", {"flags": 0x80}, BAD_FIELD),
    ("output length above the digest", {"out_len": 33}, BAD_LENGTH),
    ("key slot not 0", {"key_slot": 1}, BAD_FIELD),
    ("FLAG_KEEP_CTX", {"flags": 1 << qm.FLAG_KEEP_CTX}, BAD_FIELD),
    ("reserved bytes 40..47", {"rsvd40": 1 << 40}, BAD_FIELD),
    ("reserved bytes 54..55", {"rsvd54": 0x100}, BAD_FIELD),
    ("reserved ctl bit 4", {"rsvd_ctl": 1}, BAD_FIELD),
    ("ctl bit 3 in a chain", {"hgt_child": True}, BAD_FIELD),
    ("reserved widths bit 3", {"rsvd_widths": 0x08}, BAD_FIELD),
    ("reserved widths bit 7", {"rsvd_widths": 0x80}, BAD_FIELD),
    ("pre_src 3", {"pre_src": 3}, BAD_FIELD),
    ("ctx not 0 without a context prefix", {"ctx_slot": 1}, BAD_FIELD),
    ("context slot past the count", {"pre_src": sm.SEQ_PRE_CTX, "ctx_slot": "num_ctx"},
     BAD_FIELD),
    ("step count 0", {"step_count": 0}, BAD_FIELD),
    ("n 15", {"n": 15, "src_len": 15}, BAD_LENGTH),
    ("n 33 in SHA-256", {"n": 33, "src_len": 33}, BAD_LENGTH),
    ("XMSS form with n 16 in SHA-256", {"xmss": True, "cv_off": 0}, BAD_LENGTH),
    ("slen not n", {"src_len": 17}, BAD_LENGTH),
    ("olen neither 0 nor n", {"out_len": 8}, BAD_LENGTH),
    ("template of 0 bytes", {"tmpl_len": 0}, BAD_FIELD),
    ("template of 120 bytes in SHA-256", {"tmpl_len": 120}, BAD_FIELD),
    ("step counter width 0", {"ctr_bytes": 0}, BAD_FIELD),
    ("step counter width 5", {"ctr_bytes": 5}, BAD_FIELD),
    ("chain index width 5", {"cidx_bytes": 5}, BAD_FIELD),
    ("unused chain index with an offset", {"cidx_bytes": 0, "cidx_val": 0}, BAD_FIELD),
    ("unused chain index with a value", {"cidx_bytes": 0, "cidx_off": 0}, BAD_FIELD),
    ("chain value past the template", {"cv_off": 25}, BAD_FIELD),
    ("step counter past the template", {"ctr_off": 37}, BAD_FIELD),
    ("step counter over the chain value", {"ctr_off": 20}, BAD_FIELD),
    ("step counter over the chain index", {"ctr_off": 16}, BAD_FIELD),
    ("step counter does not fit its width", {"ctr_bytes": 1, "ctr_off": 21,
                                             "start_ctr": 250}, BAD_FIELD),
    ("chain index does not fit its width", {"cidx_bytes": 1, "cidx_val": 256}, BAD_FIELD),
    ("XMSS form in SHA-2 without a prefix", {"mode": qm.MODE_SHA512, "xmss": True,
                                             "pre_src": sm.SEQ_PRE_NONE, "cv_off": 0,
                                             "n": 64, "src_len": 64}, BAD_FIELD),
    ("XMSS form with a chain value offset", {"mode": qm.MODE_SHA512, "xmss": True, "n": 64,
                                             "src_len": 64}, BAD_FIELD),
    ("SHAKE256 with a prefix", {"mode": qm.MODE_SHAKE256}, BAD_FIELD),
]

TREE_BAD = [
    ("mode SHA-384", {"mode": qm.MODE_SHA384}, qm.ST_BAD_MODE),
    ("leaf count 0", {"leaf_count": 0}, BAD_FIELD),
    ("leaf count 1", {"leaf_count": 1}, BAD_FIELD),
    ("leaf count 4,097", {"leaf_count": 4097}, BAD_FIELD),
    ("reserved ctl bit 4", {"rsvd_ctl": 1}, BAD_FIELD),
    ("SHAKE256 with a prefix", {"mode": qm.MODE_SHAKE256}, BAD_FIELD),
    ("slen not leaf count x n", {"src_len": 32 * 4095}, BAD_LENGTH),
    ("n 65 in SHA-512", {"mode": qm.MODE_SHA512, "n": 65}, BAD_LENGTH),
    ("template of 120 bytes in SHA-256", {"tmpl_len": 120}, BAD_FIELD),
    ("template of 240 bytes in SHA-512", {"mode": qm.MODE_SHA512, "tmpl_len": 240}, BAD_FIELD),
    ("children overlap", {"right_off": 40}, BAD_FIELD),
    ("right child past the template", {"right_off": 55}, BAD_FIELD),
    ("height over the node index", {"hgt_off": 16}, BAD_FIELD),
    ("height width 5", {"hgt_bytes": 5}, BAD_FIELD),
    ("node index width 5", {"idx_bytes": 5}, BAD_FIELD),
    ("unused height with an offset", {"hgt_bytes": 0}, BAD_FIELD),
    ("unused node index with an offset", {"idx_bytes": 0}, BAD_FIELD),
    ("XMSS form with children offsets", {"xmss": True, "right_off": 0}, BAD_FIELD),
    ("XMSS key-and-mask word over the node index", {"xmss": True, "left_off": 0,
                                                    "right_off": 0, "tmpl_len": 20},
     BAD_FIELD),
    ("largest node index does not fit", {"idx_bytes": 1, "idx_off": 18}, BAD_FIELD),
    ("spill area one byte short", {"spill_len": -1}, qm.ST_BAD_SPILL),
    ("spill area absent", {"spill_len": 0}, qm.ST_BAD_SPILL),
]


class HceChainBadTest(HceSeqTestBase):
    """Bad chain descriptors among good ones."""

    max_cycles = 20_000
    chain_cases = CHAIN_BAD
    tree_cases = []

    def _good_chain(self):
        gen = self.env.gen
        spec = sm.ChainSpec(tmpl_len=40, n=16, cv_off=22, step_count=15, ctr_off=18,
                            ctr_bytes=4, cidx_off=14, cidx_bytes=4, cidx_val=3,
                            pre_src=sm.SEQ_PRE_MEM)
        return gen.seq_job(qm.OP_CHAIN, qm.MODE_SHA256, spec, gen.rng.randbytes(16),
                           gen.rng.randbytes(40), gen.rng.randbytes(64))

    def _good_tree(self):
        gen = self.env.gen
        n, count = 32, 4096
        spec = sm.TreeSpec(tmpl_len=22 + 2 * n, n=n, left_off=22, right_off=22 + n, hgt_off=14,
                           hgt_bytes=4, idx_off=18, idx_bytes=4, leaf_count=count,
                           pre_src=sm.SEQ_PRE_MEM)
        per_part, parts = sm.spill_need(self.env.cfg, qm.MODE_SHA256, 0, False, n, count)
        spec.spill_len = per_part * parts
        return gen.seq_job(qm.OP_TREE, qm.MODE_SHA256, spec, gen.rng.randbytes(n * count),
                           gen.rng.randbytes(22 + 2 * n), gen.rng.randbytes(64))

    def good_job(self):
        rng = self.env.rng
        return self.env.gen.random_chain_job(rng.choice(sm.SEQ_MODES), steps=rng.randint(1, 10))

    def _edited(self, good, name, changes, status):
        view = self.env.gen.seq_view(good)
        for key, value in changes.items():
            if value == "num_ctx":
                value = self.env.cfg.num_ctx
            if key == "spill_len" and value < 0:
                value = view.spec.spill_len + value
            target = view.spec if hasattr(view.spec, key) else view
            setattr(target, key, value)
        model_status = sm.check_descriptor(view, self.env.cfg)
        self.require(model_status == status,
                     f"{name}: the sequencer model gives {qm.STATUS_NAMES[model_status]}, the "
                     f"specification {qm.STATUS_NAMES[status]}")
        return qm.HceDescriptor.unpack(view.pack())

    async def seq_body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        await self.prepare(latency=(0, 20), backpressure=0.05, ring_log2=4)
        good_chain = self._good_chain()
        good_tree = self._good_tree()
        self.require(sm.check_descriptor(env.gen.seq_view(good_chain), cfg) == qm.ST_OK and
                     sm.check_descriptor(env.gen.seq_view(good_tree), cfg) == qm.ST_OK,
                     "the base chain or tree job is not valid by the model")
        cases = [(good_chain, c) for c in self.chain_cases] + \
            [(good_tree, c) for c in self.tree_cases]
        jobs = {q: [] for q in range(cfg.num_queues)}
        for i, (good, (name, changes, status)) in enumerate(cases):
            desc = self._edited(copy.deepcopy(good), name, changes, status)
            desc.tag = env.gen.tag()
            jobs[i % cfg.num_queues].append(desc)
        # Good jobs of the same kind among them, one per queue.
        for q in range(cfg.num_queues):
            jobs[q].insert(rng.randint(0, len(jobs[q])), self.good_job())
        drv = env.driver
        exps = []
        for q, descs in jobs.items():
            for desc in descs:
                exp = drv.write_descriptor(q, desc)
                exps.append(exp)
                # Bad jobs write nothing: no spill area is writable for them.
                if exp.status == qm.ST_OK and desc.opcode == qm.OP_TREE:
                    view = env.gen.seq_view(desc)
                    env.mem.allow_write(("spill", view.spec.spill_addr), view.spec.spill_addr,
                                        max(view.spec.spill_len, 1), "spill")
                if len(self.model.queues[q].outstanding) >= 14:
                    await drv.doorbell(q)
                    await drv.wait_all(max_idle=60_000)
            await drv.doorbell(q)
        await drv.wait_all(max_idle=60_000)
        bad = sum(1 for e in exps if e.status != qm.ST_OK)
        self.require(bad == len(cases), f"{bad} jobs predicted to fail, {len(cases)} cases")
        await drv.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {len(cases)} bad-input cases; "
                    f"{env.cpl_sb.summary()}")
