"""The RAS tests' figures, printed as PERF lines after every other RAS test of the group.

`PERF ras_jobs_lost <n> descriptors limit 0`: descriptors the RAS tests submitted minus the
completion records they saw (a record lost to a failed record write counts as seen once
CQ_TAIL has passed it); any other value fails. `PERF ras_injections_run <n> cases limit <m>`:
the injection cases that ran here with their acceptance checked (the bus-error, log and
time-out cases are not injections and do not count); the limit is the reference model's floor,
two per protected RAM and two per parity group, as a count of cases. This group runs four cases
(one and two bits, next write and next read) of every SECDED RAM but the key store
(HceRasInjectTest: the aclk RAMs; HceRasFloorTest: the context store and the node stack) and
the bank's three parity kinds; the key store's cases and the other parity groups run in the
independent RAS groups (indep_ras, indep_parity) and are not counted here.
"""

import hce_ras_model as rm
from hce_ras_test_base import HceRasTestBase


class HceRasSummaryTest(HceRasTestBase):
    """PERF lines of the RAS group."""

    max_cycles = 1_000

    async def body(self):
        base = HceRasTestBase
        injections = [c for c in base.cases if not c.startswith(("axi_", "log_", "timeout_"))]
        lost = base.submitted - base.seen
        self.report(f"PERF ras_injections_run {len(injections)} cases limit "
                    f"{rm.required_injection_cases(self.env.cfg)}")
        self.report(f"PERF ras_jobs_lost {lost} descriptors limit 0")
        self.report(f"{self.get_type_name()} ({self.env.cfg.name}): injection cases run: "
                    f"{', '.join(injections)}")
        if lost != 0:
            raise AssertionError(f"ras_jobs_lost is {lost} ({base.submitted} submitted, "
                                 f"{base.seen} records seen), the specification's limit is 0")
