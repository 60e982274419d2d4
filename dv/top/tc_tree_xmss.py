"""Random tree jobs in the XMSS form on every queue against the sequencer model.

The XMSS form of tree jobs (programming model, "Chain and tree jobs", "Forms"; RFC 8391,
sections 4.1.4 and 4.1.5): each node derives its key and two bitmasks with PRF calls on the
patched template and computes H(KEY, (left xor BM0) || (right xor BM1)); leaf counts that are
not powers of two carry the last node of an odd level up (the L-tree). SHA-256 with n = 32 and
SHA-512 with n = 64 (prefix from memory), SHAKE256 with n of 16 to 32; XMSS-form trees take a
whole core (never split); otherwise as tc_tree_random. The idle allowance comes from the jobs'
specified work, as in tc_chain_xmss.
"""

import hce_seq_model as sm
from tc_chain_xmss import xmss_allowance
from tc_tree_random import HceTreeRandomTest


class HceTreeXmssTest(HceTreeRandomTest):
    """Random XMSS-form tree jobs, every mode, every queue."""

    max_cycles = 1_800_000
    forms = [(mode, True) for mode in sm.SEQ_MODES]

    async def submit_all(self, jobs, max_idle=None):
        idle, _ = xmss_allowance(self, jobs)
        return await super().submit_all(jobs, max_idle=idle)
