"""pytest entry of the core-level tests: one Verilator simulation per group and seed.

Each function runs one cocotb module of dv/engine on hce_core alone (rtl/core/core.f), driven
by core_tb.CoreTb, with the core checker (dv/assert/hce_core_bind.sv) and the common-cell
checkers bound. These groups exercise the ports that the framing unit never drives: the
one-cycle midstate and block loads, context restore and save, CINIT_KEEP, and per-lane jobs
of a dual-lane pass. Expected values: hashlib, and for intermediate chaining values the
compression functions of core_ref.py (written from FIPS 180-4 and FIPS 202).
Run: build/venv/bin/python -m pytest -q dv/engine/test_core.py (one seed: HCE_SEED=2 ...)
"""

from pathlib import Path

import pytest

import hce_sim

ROOT = Path(__file__).resolve().parents[2]
BUILD_NAME = "core"
HCE_TIER = 1


def _sources():
    srcs = [str(ROOT / "rtl" / "pkg" / "hce_pkg.sv")]
    for path in hce_sim.read_filelist("rtl/common/common.f", "rtl/core/core.f",
                                      "dv/assert/assert.f") + [
            str(ROOT / "dv" / "assert" / "hce_core_chk.sv"),
            str(ROOT / "dv" / "assert" / "hce_core_bind.sv")]:
        if path not in srcs:
            srcs.append(path)
    return srcs


def hce_build(item):
    return BUILD_NAME


GROUPS = [
    ("test_core_save_restore", 61),
    ("test_core_midstate", 62),
    ("test_core_keep", 63),
    ("test_core_lane_jobs", 64),
    ("test_core_blk_load", 65),
]


@pytest.mark.parametrize("module,group_seed", GROUPS, ids=[g[0] for g in GROUPS])
def test_core(module, group_seed, seed):
    hce_sim.run(BUILD_NAME, "hce_core", _sources(), module, seed=seed,
                sim_seed=group_seed + 1000 * (seed - 1),
                extra_env={"COCOTB_LOG_LEVEL": "WARNING"})
