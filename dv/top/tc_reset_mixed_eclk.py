"""The eclk domain's reset alone with sessions, chain jobs and MAC jobs in flight."""

from tc_reset_mixed_base import HceResetMixedTestBase


class HceResetMixedEclkTest(HceResetMixedTestBase):
    """Engine-domain reset alone with sessions, chains and MAC jobs in the engines."""

    domain = "eclk"
