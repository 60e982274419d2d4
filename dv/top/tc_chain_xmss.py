"""Random chain jobs in the XMSS form on every queue against the sequencer model.

The XMSS form (programming model, "Chain and tree jobs", "Forms"; RFC 8391, sections 3.1.2 and
5.1): each step derives its key and bitmask with PRF calls on the patched template, whose last
four bytes are the key-and-mask word, and computes F(KEY, X xor BM). SHA-256 with n = 32 and
SHA-512 with n = 64 (prefix toByte(3, n) || SEED as one block from memory), SHAKE256 with n of
16 to 32 and no prefix; otherwise as tc_chain_random.
"""

import hce_seq_model as sm
from tc_chain_random import HceChainRandomTest


class HceChainXmssTest(HceChainRandomTest):
    """Random XMSS-form chain jobs, every mode, every queue."""

    forms = [(mode, True) for mode in sm.SEQ_MODES]
