"""SHA-256 (FIPS 180-4) end to end: one descriptor, one queue."""

import hce_queue_model as qm
from tc_smoke_base import HceSmokeBase


class HceSmokeSha256Test(HceSmokeBase):
    """SHA-256 smoke test."""

    mode = qm.MODE_SHA256
