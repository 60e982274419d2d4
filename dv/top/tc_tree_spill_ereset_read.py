"""The engine domain's reset alone a seeded delay after the AR of a tree's refill read."""

from tc_tree_spill_ereset_base import HceTreeSpillEresetBase


class HceTreeSpillEresetReadTest(HceTreeSpillEresetBase):
    """erst_ni alone while the refill read's words cross to the node stack."""

    trigger = "refill"
