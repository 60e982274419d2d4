"""Chain and tree jobs end to end: random plain-form chains and trees of SHA-256, SHA-512 and
SHAKE256, and descriptors that fail the chain and tree checks, mixed on every queue.

Each chain job has a random template length (one or two blocks), random counter and chain index
widths, random non-overlapping field offsets, a random counter start, 1 to 12 steps (one job of
255), no prefix or a prefix block from memory (SHA-2). Each tree job has 2 to 40 leaves (one of
300), random height and node index widths, a random node index base, the height of the node or
of its children, random field offsets, no prefix or a prefix block from memory, and its spill
area of the size it needs. The expected completion and output come from the sequencer's
reference model (dv/model/hce_seq_model.py), which its own tests check against hashlib. The bad
descriptors cover S1 (step count 0, a reserved byte, a prefix with SHAKE256, a leaf count of 1,
a reserved tree control bit), S2 (n out of range, slen wrong, olen not 0 or n), S3 (a field past
the template, two overlapping fields, a counter that does not fit its width) and S4 (a spill
area one byte short); none may read or write anything.
"""

import hce_seq_model as sm
from hce_seq_jobs import chain_job, chain_spec, install, tree_job, tree_spec
from hce_test_base import HceBaseTest

MODES = (sm.MODE_SHA256, sm.MODE_SHA512, sm.MODE_SHAKE256)


class HceSeqSmokeTest(HceBaseTest):
    """Random chain and tree jobs and bad descriptors against the sequencer model."""

    max_cycles = 370_000

    def bad_jobs(self):
        env = self.env
        rng = env.rng
        bad = []

        def job(mutate, mode=sm.MODE_SHA256, **kw):
            spec = chain_spec(rng, mode, steps=rng.randint(1, 4))
            d = chain_job(env, mode, spec, **kw)
            mutate(d, d.spec)
            bad.append(d)

        job(lambda d, s: setattr(s, "step_count", 0))                       # S1
        job(lambda d, s: setattr(s, "rsvd54", 1))                           # S1
        job(lambda d, s: setattr(s, "pre_src", sm.SEQ_PRE_MEM), sm.MODE_SHAKE256)  # S1
        job(lambda d, s: setattr(s, "n", 33))                               # S2
        job(lambda d, s: setattr(d, "src_len", s.n + 1))                    # S2
        job(lambda d, s: setattr(d, "out_len", s.n - 1))                    # S2
        job(lambda d, s: setattr(s, "cv_off", s.tmpl_len - s.n + 1))        # S3: past the end
        job(lambda d, s: setattr(s, "tmpl_len", 0))                         # S3

        def overlap(d, s):
            s.ctr_off = s.cv_off                                            # S3: overlap
        job(overlap)

        def no_fit(d, s):
            s.ctr_bytes = 1                                                 # S3: counter fit
            s.start_ctr = 255
            s.step_count = 2
        job(no_fit)

        def tree(mutate, mode=sm.MODE_SHA256):
            d = tree_job(env, mode, tree_spec(rng, mode, leaves=rng.randint(2, 9)))
            mutate(d, d.spec)
            bad.append(d)

        tree(lambda d, s: setattr(s, "leaf_count", 1))                       # S1
        tree(lambda d, s: setattr(s, "rsvd_ctl", 1))                         # S1
        tree(lambda d, s: setattr(d, "src_len", d.src_len - 1))              # S2
        tree(lambda d, s: setattr(s, "right_off", s.left_off))               # S3: overlap

        def spill_short(d, s):
            s.n, s.leaf_count = 64, 1024                                     # S4: R = 64 bytes
            d.src_len = 64 * 1024
            d.src_addr = env.mem.alloc(d.src_len)
            s.tmpl_len, s.left_off, s.right_off = 130, 0, 64
            s.hgt_bytes = s.idx_bytes = s.hgt_off = s.idx_off = 0
            s.spill_len = 63
            d.out_len = 0
        tree(spill_short, sm.MODE_SHA512)
        return bad

    async def body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        install(env)
        await self.setup_queues()
        good = []
        for i in range(12 if cfg.num_cores > 1 else 8):
            mode = MODES[i % len(MODES)]
            good.append(chain_job(env, mode, chain_spec(rng, mode)))
        good.append(chain_job(env, sm.MODE_SHA256, chain_spec(rng, sm.MODE_SHA256, steps=255)))
        for i in range(9 if cfg.num_cores > 1 else 6):
            mode = MODES[i % len(MODES)]
            good.append(tree_job(env, mode, tree_spec(rng, mode)))
        good.append(tree_job(env, sm.MODE_SHA256, tree_spec(rng, sm.MODE_SHA256, leaves=300)))
        mixed = good + self.bad_jobs()
        rng.shuffle(mixed)
        jobs = {q: mixed[q::cfg.num_queues] for q in range(cfg.num_queues)}
        # The 255-step job of two blocks a step runs about 37,000 eclk cycles alone.
        await self.run_traffic(jobs, max_batch=4, max_gap=50, max_idle=150_000)
        self.report(f"{self.get_type_name()} ({cfg.name}): {len(good)} chain and tree jobs, "
                    f"{len(mixed) - len(good)} bad descriptors: {env.cpl_sb.summary()}")
