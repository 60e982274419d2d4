"""Unit test of the RAS unit's SECDED RAM crossing (hce_ras_ram_cdc) with four ports, the node
stacks' shape: one injection command, one access injected; every error report an event or a
drop, and only the drops of logged classes counted (RAS_CTRL.LOG_CORR 0 and 1).

Builds hce_ras_ram_cdc alone (NumPorts = 4, a 72-bit codeword) with the package, the common
cells, the RAS unit's crossing cells and the bound checkers (dv/assert/assert.f and the RAS
unit's bind file), once, in build/ras/ras_ram_cdc, and runs the cocotb module ras_ram_cdc_tb
once per seed (dv/conftest.py).
Run: .venv/bin/python -m pytest -q dv/ras (one seed: HCE_SEED=2 ...)
"""

import hce_sim

HCE_TIER = 2  # dv/conftest.py: a short build, started after the engine's

PORTS = 4        # hce_pkg::MAX_CORES: the node stack cell of Datacenter-RoT
CODE_W = 72      # a node stack word: 64 data bits and 8 check bits
ADDR_W = 6       # hce_pkg::STK_ADDR_W


def hce_build(item):
    """One build for every test of this module."""
    return ("ras_ram_cdc", ())


def test_ras_ram_cdc(seed):
    srcs = hce_sim.read_filelist("rtl/pkg/pkg.f", "rtl/common/common.f", "dv/assert/assert.f")
    srcs += [str(hce_sim.ROOT / p) for p in (
        "rtl/ras/hce_ras_cdc_ev.sv", "rtl/ras/hce_ras_cmd_cdc.sv",
        "rtl/ras/hce_ras_drop_cdc.sv", "rtl/ras/hce_ras_ram_cdc.sv",
        "dv/assert/hce_ras_chk.sv", "dv/assert/hce_ras_cdc_chk.sv",
        "dv/assert/hce_ras_scrub_chk.sv", "dv/assert/hce_ras_bind.sv")]
    hce_sim.run("ras/ras_ram_cdc", "hce_ras_ram_cdc", srcs, "ras_ram_cdc_tb", seed=seed,
                parameters={"CodeW": CODE_W, "AddrW": ADDR_W, "NumPorts": PORTS})
