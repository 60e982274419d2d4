"""A chain job with a two-block template starts in a lane beside the other lane's running chain.

The dispatcher pairs two SHA-256 plain-form chain jobs into one core, and a core takes a
second pair behind the first (dispatcher, "Core and lane choice": room in both lanes); the
sequencer runs the two lanes' steps in lockstep passes, and a lane whose job has ended leaves
the other to go on alone, so the next job of that lane joins the other lane's running chain
(sequencer specification, "In-flight pairing"). A SHA-256 template of 56 to 119 bytes takes
two blocks, both patched per step ("Chain step pipeline").

On one queue, so that each pair takes its jobs in submission order, lane 0 first: per core
one pair of a one-step chain (lane 0) and a chain of 30 to 40 steps (lane 1), then per core
one pair of a chain with a two-block template (lane 0) and a short chain (lane 1); every job
without a prefix and with FLAG_NO_PAIR clear, so that the lanes' passes start alike. The
two-block job starts when the one-step job has ended, beside the long chain. Every record and
output comes from the sequencer model; the test also requires that a two-block job ran in
lane 0 of a core while a long chain ran in its lane 1 (the case is reached).
"""

import hce_queue_model as qm
import hce_seq_model as sm
from tc_chain_base import HceSeqTestBase

MODE = sm.MODE_SHA256
# Template lengths that fit one block, and those that need two (the padding's 0x80 byte and
# the 64-bit length after the template, in 64-byte blocks).
ONE_BLOCK = (1, sm.BLOCK_BYTES[MODE] - 1 - sm.LENGTH_FIELD_BYTES[MODE])
TWO_BLOCKS = (ONE_BLOCK[1] + 1, sm.TMPL_MAX[MODE])


class HceChainLaneJoinTest(HceSeqTestBase):
    """Two-block chain jobs joining a running chain in the other lane."""

    max_cycles = 60_000

    async def seq_body(self):
        env = self.env
        cfg = env.cfg
        gen = env.gen
        rng = env.rng
        await self.prepare(latency=(0, 20), backpressure=0.05, ring_log2=5)
        none = [sm.SEQ_PRE_NONE]
        first = []
        second = []
        for _ in range(cfg.num_cores):
            first.append(gen.random_chain_job(MODE, steps=1, pre_choices=none,
                                              tmpl_lens=ONE_BLOCK))
            first.append(gen.random_chain_job(MODE, steps=rng.randint(30, 40), pre_choices=none,
                                              tmpl_lens=ONE_BLOCK))
        for _ in range(cfg.num_cores):
            second.append(gen.random_chain_job(MODE, steps=rng.randint(2, 4), pre_choices=none,
                                               tmpl_lens=TWO_BLOCKS))
            second.append(gen.random_chain_job(MODE, steps=rng.randint(1, 3), pre_choices=none,
                                               tmpl_lens=ONE_BLOCK))
        _, exps = await self.submit_all({0: first + second})
        longs = {e.sq_index for e in exps[1:2 * cfg.num_cores:2]}
        joins = {e.sq_index for e in exps[2 * cfg.num_cores::2]}
        joined = [(a, b) for a, b in self.mon.lane_partners()
                  if a.sq_index in joins and b.sq_index in longs]
        self.require(joined, "no two-block chain job ran in lane 0 beside a running long chain "
                     "in lane 1: the case was not reached")
        self.require(env.cpl_sb.by_status == {qm.ST_OK: len(exps)},
                     f"every chain job ends ST_OK: {env.cpl_sb.summary()}")
        self.report(f"{self.get_type_name()} ({cfg.name}): {len(joined)} two-block jobs joined "
                    f"a running chain; {env.cpl_sb.summary()}")
