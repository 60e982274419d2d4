"""CHAIN parity injection into the upper half (lane 1's), then a split SHA-256 tree job
(tc_par_idle_half_tree: WORD0 0 with BIT 32, and a random word 1 to 7 with a random bit from
32). Where the specification's order gives lane 1 no node (3 or 5 leaves) and lane 1 starts
no block, the command may stay armed for a SHA-512 job after the tree."""

from tc_par_idle_half_tree import HceParIdleHalfTreeBase


class HceParIdleHalfTreeHighTest(HceParIdleHalfTreeBase):
    """Upper half of the chaining words, split SHA-256 tree."""

    HALF = 1
