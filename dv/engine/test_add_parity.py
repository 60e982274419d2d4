"""pytest entry of the predicted adder-sum parity check: the cocotb module add_par_check on
the wrapper hce_add_par_formal (dv/formal/hce_add_par_formal.sv, whose concurrent assertions
are the properties that dv/formal/add_par.sby proves) in Verilator, once per seed. The core is
the same in both shipped configurations, so the wrapper has no configuration parameter.
Run: .venv/bin/python -m pytest -q dv/engine/test_add_parity.py (one seed: HCE_SEED=2 ...)
"""

from pathlib import Path

import hce_sim

ROOT = Path(__file__).resolve().parents[2]
BUILD_NAME = "add_par"
HCE_TIER = 1


def _sources():
    return [str(ROOT / p) for p in (
        "rtl/pkg/hce_pkg.sv", "rtl/core/hce_core_pkg.sv", "rtl/core/hce_add_prefix.sv",
        "rtl/core/hce_csa.sv", "rtl/core/hce_sha2_round.sv", "rtl/core/hce_sha2_sched.sv",
        "rtl/core/hce_core_chain.sv", "dv/formal/hce_add_par_formal.sv")]


def hce_build(item):
    return BUILD_NAME


def test_add_parity(seed):
    hce_sim.run(BUILD_NAME, "hce_add_par_formal", _sources(), "add_par_check", seed=seed,
                extra_env={"COCOTB_LOG_LEVEL": "WARNING"})
