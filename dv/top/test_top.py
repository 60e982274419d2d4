"""pytest entry of the hce_top tests: one simulation per group, configuration and seed.

Both shipped configurations are built through hce_top's Config parameter
(hce_pkg::CONFIG_DATACENTER_ROT = 0, hce_pkg::CONFIG_SECURE_BOOT = 1), with the port protocol
checkers bound. Each group is its own simulation, so that a bound assertion that stops one
group does not hide the results of another, and runs once per seed (dv/conftest.py), handed to
the tests as HCE_SEED. The simulations of one configuration share one build,
build/top_<config>; pytest-xdist runs them in parallel (`make test`). Each simulation writes
its report lines (results and PERF measurements) to report_<group>.txt in its folder,
build/top_<config>/grp_<group>_s<seed>/; the test prints them, and pytest's closing summary
repeats the PERF lines.
Run: .venv/bin/python -m pytest -q dv/top (one seed: HCE_SEED=2 ...)
"""

import sys

import pytest

import hce_sim

# The cocotb tests import the queue and hash models in dv/model and the testbench in dv/top.
for _sub in ("model", "top"):
    _path = str(hce_sim.ROOT / "dv" / _sub)
    if _path not in sys.path:
        sys.path.insert(0, _path)

from hce_cover_report import BUILD_ARGS as COVER_BUILD_ARGS  # noqa: E402
from hce_cover_report import plusargs as cover_plusargs  # noqa: E402

CONFIGS = {"datacenter_rot": 0, "secure_boot": 1}
# Every bound checker: the common cells', each unit's and the top-level ports' (one list).
CHECKERS = "dv/assert/all.f"
# Internal signals a test reads (dv/top/hce_pair_monitor.py: each engine's job header and
# status ports, the core's block-take lane mask and word size), public in the build; every
# other signal below the top level is not.
PUBLIC = [("hce_engine", "job_*"), ("hce_engine", "sts_*"), ("hce_core", "buf_take"),
          ("hce_core", "w32_q")]
HCE_TIER = 0  # dv/conftest.py: the longest builds, started first
# (group, configurations), the longest first so that they start first. The specification's
# performance limits are for Datacenter-RoT.
GROUPS = [("sweep", ("datacenter_rot", "secure_boot")),
          ("traffic", ("datacenter_rot", "secure_boot")),
          ("pairing", ("datacenter_rot", "secure_boot")),
          ("boundary", ("datacenter_rot", "secure_boot")),
          ("memory", ("datacenter_rot", "secure_boot")),
          ("control", ("datacenter_rot", "secure_boot")),
          ("aclk_reset", ("datacenter_rot", "secure_boot")),
          ("eclk_reset", ("datacenter_rot", "secure_boot")),
          ("errors", ("datacenter_rot", "secure_boot")),
          ("reset", ("datacenter_rot", "secure_boot")),
          ("mac", ("datacenter_rot", "secure_boot")),
          ("perf", ("datacenter_rot",)),
          ("pair_perf", ("datacenter_rot",)),
          ("seq", ("datacenter_rot", "secure_boot")),
          ("seq_perf", ("datacenter_rot",)),
          ("basic", ("datacenter_rot", "secure_boot"))]
# Simulations that fail because of a design fault not fixed yet: (group, config) -> reason.
XFAIL = {(group, config): "aclk reset alone under traffic: the framing unit's lane-data "
         "handshake checker (a_valid_held) fires in the eclk domain, valid dropped before ready"
         for group in ("aclk_reset",) for config in CONFIGS}
XFAIL[("seq_perf", "datacenter_rot")] = ("chain and tree sequencer: jobs do not run paired in the "
                                         "two lanes and the midstate loads word by word, so "
                                         "top_chain_16x15_eclk and "
                                         "top_tree_sha256_eclk_per_node miss their limits")
CASES = [pytest.param(group, config, id=f"{group}_{config}",
                      marks=[pytest.mark.xfail(strict=False, reason=XFAIL[(group, config)])]
                      if (group, config) in XFAIL else [])
         for group, configs in GROUPS for config in configs]


def _sources():
    return hce_sim.read_filelist("rtl/top/top.f", CHECKERS)


def hce_build(item):
    return f"top_{item.callspec.params['config']}"


@pytest.mark.parametrize("group,config", CASES)
def test_top(group, config, seed, record_property):
    sel = CONFIGS[config]
    name = f"top_{config}"
    report = hce_sim.run_dir(name, f"grp_{group}", seed) / f"report_grp_{group}.txt"
    try:
        hce_sim.run(name, "hce_top", _sources(), f"grp_{group}", parameters={"Config": sel},
                    seed=seed, build_args=COVER_BUILD_ARGS, public=PUBLIC,
                    plusargs=cover_plusargs(f"grp_{group}"), extra_env={"HCE_CONFIG": str(sel)})
    finally:
        if report.exists():
            text = report.read_text()
            print(text, end="")
            for line in text.splitlines():
                if line.startswith("PERF "):
                    record_property("perf", f"{line} ({config}, HCE_SEED={seed})")
