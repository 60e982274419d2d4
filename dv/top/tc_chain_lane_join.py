"""Chain jobs with two-block templates start in a lane beside the other lane's running chain.

The dispatcher pairs two SHA-256 plain-form chain jobs into one core, and a core takes a
second pair behind the first (dispatcher, "Core and lane choice": room in both lanes); the
sequencer runs the two lanes' steps in lockstep passes, and a lane whose job has ended leaves
the other to go on alone, so the next job of that lane joins the other lane's running chain
(sequencer specification, "In-flight pairing"). A SHA-256 template of 56 to 119 bytes takes
two blocks, both patched per step ("Chain step pipeline").

On one queue, so that each pair takes its jobs in submission order, lane 0 first: per core a
pair of a one-step chain (lane 0) and a chain of 30 to 40 steps (lane 1), then per core a pair
of a two-block chain of 45 to 55 steps (lane 0) and a short two-block chain (lane 1); every
job without a prefix and with FLAG_NO_PAIR clear, so that the lanes' passes start alike. The
long two-block job starts in lane 0 when the one-step job has ended, beside the chain of lane
1; the short one starts in lane 1 when that chain has ended, beside the long two-block job.
Every record and output comes from the sequencer model; the test also requires that both
happened on some core (the case is reached in each lane).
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
            second.append(gen.random_chain_job(MODE, steps=rng.randint(45, 55),
                                               pre_choices=none, tmpl_lens=TWO_BLOCKS))
            second.append(gen.random_chain_job(MODE, steps=rng.randint(2, 4), pre_choices=none,
                                               tmpl_lens=TWO_BLOCKS))
        _, exps = await self.submit_all({0: first + second})
        count = 2 * cfg.num_cores
        ones = {e.sq_index for e in exps[1:count:2]}            # lane 1: the one-block chains
        lane0 = {e.sq_index for e in exps[count::2]}           # two-block jobs of lane 0
        lane1 = {e.sq_index for e in exps[count + 1::2]}       # two-block jobs of lane 1
        joined = [0, 0]          # two-block jobs that started beside a running chain, per lane
        for a, b in self.mon.lane_partners():
            if a.sq_index in lane0 and b.sq_index in ones:
                joined[0] += 1
            elif a.sq_index in lane0 and b.sq_index in lane1:
                joined[1] += 1
        for lane in (0, 1):
            self.require(joined[lane], f"no two-block chain job started in lane {lane} beside a "
                         f"running chain: the case was not reached")
        self.require(env.cpl_sb.by_status == {qm.ST_OK: len(exps)},
                     f"every chain job ends ST_OK: {env.cpl_sb.summary()}")
        self.report(f"{self.get_type_name()} ({cfg.name}): two-block jobs started beside a "
                    f"running chain: {joined[0]} in lane 0, {joined[1]} in lane 1; "
                    f"{env.cpl_sb.summary()}")
