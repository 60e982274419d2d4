"""SHA3-256 (FIPS 202) end to end: one descriptor, one queue."""

import hce_queue_model as qm
from tc_smoke_base import HceSmokeBase


class HceSmokeSha3Test(HceSmokeBase):
    """SHA3-256 smoke test."""

    mode = qm.MODE_SHA3_256
