"""eclk reset alone under MAC traffic (see tc_reset_mac_base for what is checked)."""

from tc_reset_mac_base import HceResetMacTestBase


class HceResetMacEclkTest(HceResetMacTestBase):
    """erst_ni alone while MAC jobs run."""

    domain = "eclk"
