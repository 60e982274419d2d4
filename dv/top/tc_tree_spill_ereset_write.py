"""The engine domain's reset alone a seeded delay after the AW of a tree's spill write."""

from tc_tree_spill_ereset_base import HceTreeSpillEresetBase


class HceTreeSpillEresetWriteTest(HceTreeSpillEresetBase):
    """erst_ni alone while the spill write's words cross from the node stack."""

    trigger = "spill"
