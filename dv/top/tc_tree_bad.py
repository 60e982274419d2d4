"""Every bad-input status of tree jobs: the status, no output, no spill.

The tree cases of tc_chain_bad (TREE_BAD: the mode, the leaf count, the prefix with SHAKE256,
slen, n, the template length, overlapping and outlying children, height and index fields, the
XMSS-form offsets and key-and-mask word, an index that does not fit, and the spill area one
byte short and absent), each on a 4,096-leaf SHA-256 tree that passes, among good trees on
every queue; a failing job's output buffer and spill area are not writable.
"""

import hce_queue_model as qm
from tc_chain_bad import TREE_BAD, HceChainBadTest


class HceTreeBadTest(HceChainBadTest):
    """Bad tree descriptors among good ones."""

    chain_cases = []
    tree_cases = TREE_BAD

    def good_job(self):
        env = self.env
        return env.gen.random_tree_job(qm.MODE_SHA256, env.rng.randint(2, 40), cfg=env.cfg)
