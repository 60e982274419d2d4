"""pytest entry of the hce_top tests: one simulation per group of tests and configuration.

Both shipped configurations are built through hce_top's Config parameter
(hce_pkg::CONFIG_DATACENTER_ROT = 0, hce_pkg::CONFIG_SECURE_BOOT = 1), with the port protocol
checkers bound. Each group is its own simulation, so that a bound assertion that stops one
group does not hide the results of another.
"""

import sys

import hce_sim

# The cocotb runner hands this process's sys.path to the simulation as PYTHONPATH: the queue
# and hash models in dv/model and the testbench in dv/top must be on it.
for _sub in ("model", "top"):
    _path = str(hce_sim.ROOT / "dv" / _sub)
    if _path not in sys.path:
        sys.path.insert(0, _path)

CONFIGS = {"datacenter_rot": 0, "secure_boot": 1}
CHECKERS = ["dv/assert/hce_hs_chk.sv", "dv/assert/hce_top_port_chk.sv",
            "dv/assert/hce_top_bind.sv"]


def _sources():
    sources = hce_sim.read_filelist("rtl/top/top.f")
    for path in CHECKERS:
        path = str(hce_sim.ROOT / path)
        if path not in sources:
            sources.append(path)
    return sources


def _run(config, group, seed=1):
    sel = CONFIGS[config]
    hce_sim.run(f"top_{config}", "hce_top", _sources(), group,
                parameters={"Config": sel}, seed=seed,
                extra_env={"HCE_CONFIG": str(sel), "HCE_SEED": str(seed)})


def test_basic_datacenter_rot():
    _run("datacenter_rot", "grp_basic")


def test_basic_secure_boot():
    _run("secure_boot", "grp_basic")


def test_perf_datacenter_rot():
    _run("datacenter_rot", "grp_perf")


def test_traffic_datacenter_rot():
    _run("datacenter_rot", "grp_traffic")


def test_traffic_secure_boot():
    _run("secure_boot", "grp_traffic")


def test_errors_datacenter_rot():
    _run("datacenter_rot", "grp_errors")


def test_errors_secure_boot():
    _run("secure_boot", "grp_errors")


def test_reset_datacenter_rot():
    _run("datacenter_rot", "grp_reset")


def test_reset_secure_boot():
    _run("secure_boot", "grp_reset")


def test_mac_datacenter_rot():
    _run("datacenter_rot", "grp_mac")


def test_mac_secure_boot():
    _run("secure_boot", "grp_mac")
