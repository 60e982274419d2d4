"""CTRL.ABORT in the middle of tree jobs.

As tc_chain_abort (both jobs aborted together where each has a core, one after the other on
one core), with a SHA-256 tree of 1,024 leaves of 16 bytes (1,023 nodes, split over the two
lanes of a core) and a SHA-512 tree of 1,024 leaves of 64 bytes, which spills and refills (its
spill writes already issued complete into the scratch area, which stays writable): both end
ST_ABORTED with no output, and the same jobs run correctly afterwards.
"""

import hce_queue_model as qm
import hce_seq_model as sm
from tc_chain_abort import HceChainAbortTest


class HceTreeAbortTest(HceChainAbortTest):
    """Abort mid-tree; the engine goes on."""

    # aclk cycles the run after the abort may go without a record: at most the run of its
    # SHA-512 tree, 1,023 nodes of at most two blocks (a two-block template), each node
    # 2 x 88 eclk cycles (the specification's SHA-512 block figure) and 12 for its pass
    # (sequencer microarchitecture, "Cycle budgets": a split-tree pass is about 76 cycles for
    # 64 rounds), 192,324 eclk or 240,405 aclk cycles; a quarter more.
    rerun_idle = 300_000

    def _jobs(self):
        gen = self.env.gen
        cfg = self.env.cfg
        return (gen.random_tree_job(qm.MODE_SHA256, 1024, cfg=cfg, n=16,
                                    pre_choices=[sm.SEQ_PRE_MEM]),
                gen.random_tree_job(qm.MODE_SHA512, 1024, cfg=cfg, n=64,
                                    pre_choices=[sm.SEQ_PRE_MEM]))
