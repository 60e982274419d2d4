"""CTRL.ABORT in the middle of tree jobs.

As tc_chain_abort, with a SHA-256 tree of 1,024 leaves of 16 bytes (1,023 nodes, split over
the two lanes of a core) and a SHA-512 tree of 1,024 leaves of 64 bytes, which spills and
refills (its spill writes already issued complete into the scratch area, which stays
writable): both end ST_ABORTED with no output, and the same jobs run correctly afterwards.
"""

import hce_queue_model as qm
import hce_seq_model as sm
from tc_chain_abort import HceChainAbortTest


class HceTreeAbortTest(HceChainAbortTest):
    """Abort mid-tree; the engine goes on."""

    def _jobs(self):
        gen = self.env.gen
        cfg = self.env.cfg
        return (gen.random_tree_job(qm.MODE_SHA256, 1024, cfg=cfg, n=16,
                                    pre_choices=[sm.SEQ_PRE_MEM]),
                gen.random_tree_job(qm.MODE_SHA512, 1024, cfg=cfg, n=64,
                                    pre_choices=[sm.SEQ_PRE_MEM]))
