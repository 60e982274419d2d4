"""AXI errors on each kind of tree traffic.

As tc_chain_errors, for tree jobs: DECERR on the template, SLVERR on one leaf, SLVERR and
DECERR on spill writes, SLVERR and DECERR on refill reads (SHAKE256 trees of 1,024 leaves of
64 bytes, which spill; one of the model's spill or refill transfers of the kind, drawn at
random, is made to fail, and the model gives the first failing transfer in issue order), and
DECERR on the output write. A spill write error ends the job with the write status, a refill
read error with the read status, both with no output (programming model, "Chain and tree
checks").
"""

import hce_queue_model as qm
import hce_seq_model as sm
from hce_tb_memory import AXI_DECERR, AXI_SLVERR
from tc_chain_errors import HceChainErrorsTest


class HceTreeErrorsTest(HceChainErrorsTest):
    """Bus errors on template, leaf, spill, refill and output traffic of trees."""

    # Four trees of 1,024 leaves reach their first spill only a few nodes before their end
    # (the stack is 9 deep at most and holds 8), so each runs about 1,020 SHAKE256 nodes: at
    # the specification's SHAKE256 limit of 28 eclk cycles per rate block that is about 36,000
    # aclk cycles a tree on one core, more than the chain cases' budget.
    max_cycles = 320_000

    def error_cases(self):
        env = self.env
        cfg = env.cfg
        gen = env.gen
        rng = env.rng
        cases = []
        d = gen.random_tree_job(qm.MODE_SHA512, 50, cfg=cfg, pre_choices=[sm.SEQ_PRE_NONE])
        self._fault(self._view(d).spec.tmpl_addr, self._view(d).spec.tmpl_len, AXI_DECERR,
                    False)
        cases.append(("tree template DECERR", d, qm.ST_RD_DECERR))
        d = gen.random_tree_job(qm.MODE_SHA256, 200, cfg=cfg)
        self._fault(d.src_addr + rng.randrange(d.src_len), 1, AXI_SLVERR, False)
        cases.append(("tree leaf SLVERR", d, qm.ST_RD_SLVERR))
        for resp, kind in ((AXI_SLVERR, "spill"), (AXI_DECERR, "spill"), (AXI_SLVERR, "refill"),
                           (AXI_DECERR, "refill")):
            d = gen.random_tree_job(qm.MODE_SHAKE256, 1024, cfg=cfg, n=64)
            probe = self.model.seq.predict(self._view(d))
            events = [ev for ev in probe.spill_events if ev[0] == kind]
            self.require(events, f"the {kind} case has no {kind} transfer in the model")
            _, addr, length = events[rng.randrange(len(events))] if events else ("", 0, 0)
            self._fault(addr, length, resp, kind == "spill")
            base = qm.ST_WR_SLVERR if kind == "spill" else qm.ST_RD_SLVERR
            cases.append((f"tree {kind} {'DECERR' if resp == AXI_DECERR else 'SLVERR'}", d,
                          base + (1 if resp == AXI_DECERR else 0)))
        d = gen.random_tree_job(qm.MODE_SHA256, 33, cfg=cfg)
        self._fault(d.dst_addr + d.out_len // 2, 1, AXI_DECERR, True)
        cases.append(("tree output DECERR", d, qm.ST_WR_DECERR))
        return cases

    def good_job(self):
        env = self.env
        return env.gen.random_tree_job(env.rng.choice(sm.SEQ_MODES), env.rng.randint(2, 64),
                                       cfg=env.cfg)
