"""CHAIN parity injection into the lower half (lane 0's), then a split SHA-256 tree job
(tc_par_idle_half_tree: WORD0 0 with BIT 0, and a random word 1 to 7 with a random bit below
32). Lane 0 always runs nodes of the tree (part 0 and the root), so the tree must end
ST_STATE_PARITY with its log record and count."""

from tc_par_idle_half_tree import HceParIdleHalfTreeBase


class HceParIdleHalfTreeLowTest(HceParIdleHalfTreeBase):
    """Lower half of the chaining words, split SHA-256 tree."""

    HALF = 0
