"""Parity injection in every core parity group, under traffic on every queue, with both halt
policies and restart: the parity cases of tc_indep_ras_inject in a simulation of their own.

RAS unit microarchitecture ("Injection", "Parity of the core's registers", "Acceptance per
injection"): each group (state bank, chaining, block buffer, precompute, constant, capture)
with PAR_INJ_CHECK, PAR_INJ_DATA and PAR_INJ_TWO on a random core; the affected job ends
ST_STATE_PARITY with the group's source, class PARITY and the core, PAR_CNT rises, and every
other job ends ST_OK.
"""

from tc_indep_ras_inject import GROUPS, HceIndepRasInjectTest


class HceIndepParityInjectTest(HceIndepRasInjectTest):
    """Every core parity group with PAR_INJ_CHECK, PAR_INJ_DATA and PAR_INJ_TWO."""

    @staticmethod
    def cases():
        return [(grp, kind) for grp in GROUPS for kind in (0, 1, 2)]
