"""Queue aborts of session parts swept cycle by cycle over the whole part (hce_sess_tb).

The sweeps of dv/ctx/sess_abort_tests.py (see there for what is checked) with the disable of
the part's queue (the engine's queue abort of the part's queue) in place of CTRL.ABORT: the
part ends ST_ABORTED with the slot as it was, or ST_OK with its whole effect; never the queue
abort's cut placeholder. Prints its seed (HCE_SEED); cycle watchdog per step.
"""

from sess_abort_tests import NAMES, make_test

for _k, _n in enumerate(NAMES):
    globals()[f"sess_qabort_{_n}"] = make_test(_n, True, 60 + _k)
