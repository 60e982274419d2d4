"""Unit tests of the common cells: one simulation per cell, parameter set and seed.

Each simulation builds the cell (or a small test wrapper from dv/common/) with the common-cell
file list and the bound checkers of dv/assert/assert.f, once per parameter set in
build/common/<cell>_<parameters>, and runs one cocotb module from this folder once per seed
(dv/conftest.py), which seeds the module's random stimulus (cc_util.rng_for) and Verilator's
random initial state. Run: .venv/bin/python -m pytest -q dv/common (one seed: HCE_SEED=2 ...)

HCE_COMMON_RTL names another folder to take the common-cell sources from (default: rtl/common
of this checkout); it is meant for runs against a copy of the cells with a planted fault, with
HCE_BUILD_DIR pointing at a build folder of their own.
"""

import os

import pytest

import hce_sim

HERE = os.path.dirname(os.path.abspath(__file__))
COMMON_RTL = os.path.join(str(hce_sim.ROOT), "rtl", "common")
HCE_TIER = 2  # dv/conftest.py: the shortest builds, started after the engine's

# SECDED data widths of the design: the prefetch buffer banks (64 and 128 bits), the read
# buffer (data plus a 2-bit response: 66 and 130) and the write buffer (data plus byte strobes:
# 72 and 144), for the two AXI data widths; 32 is the smallest width the cells are used at.
SECDED_WIDTHS = [32, 64, 66, 72, 128, 130, 144]


def sources(*extra):
    """The package, the common cells, the bound checkers, then any test wrapper."""
    paths = hce_sim.read_filelist("rtl/pkg/pkg.f", "rtl/common/common.f", "dv/assert/assert.f")
    # A cell missing from common.f (hce_pulse_sync.sv is listed only in the top-level list) is
    # added after the listed cells, so that every cell is tested.
    listed = set(paths)
    missing = [os.path.join(COMMON_RTL, n) for n in sorted(os.listdir(COMMON_RTL))
               if n.endswith(".sv") and os.path.join(COMMON_RTL, n) not in listed]
    at = max(i for i, p in enumerate(paths) if os.path.dirname(p) == COMMON_RTL) + 1
    paths = paths[:at] + missing + paths[at:]
    other = os.environ.get("HCE_COMMON_RTL")
    if other:
        other = os.path.abspath(other)
        paths = [os.path.join(other, os.path.relpath(p, COMMON_RTL))
                 if os.path.dirname(p) == COMMON_RTL else p for p in paths]
    return paths + [os.path.join(HERE, name) for name in extra]


def hce_build(item):
    """One build per test function and parameter set (dv/conftest.py starts them first)."""
    params = dict(item.callspec.params) if hasattr(item, "callspec") else {}
    params.pop("seed", None)
    return (item.originalname, tuple(sorted(params.items())))


def macro_sources():
    """The cells with the ASAP7 macro variant of the RAM wrappers and the macro models.

    The clock gate is left out: with HCE_ASAP7_MACROS it is the platform's ICG cell, which has
    no model here, and no RAM uses it."""
    paths = [p for p in sources() if os.path.basename(p) != "hce_clk_gate.sv"]
    return paths + hce_sim.read_filelist("dv/macros/macros.f")


def run(name, toplevel, module, parameters, seed, extra=(), macros=False):
    env = {f"HCE_P_{k}": str(v) for k, v in parameters.items()}
    srcs = macro_sources() if macros else sources(*extra)
    defines = {"HCE_ASAP7_MACROS": 1} if macros else None
    hce_sim.run(f"common/{name}", toplevel, srcs, module, parameters=parameters,
                defines=defines, seed=seed, extra_env=env)


@pytest.mark.parametrize("width,depth,out_reg", [(16, 4, 0), (16, 8, 0), (24, 16, 0), (16, 4, 1),
                                                 (24, 16, 1)])
@pytest.mark.parametrize("module", ["cc_fifo_async", "cc_fifo_async_reset",
                                    "cc_fifo_async_edges"])
def test_fifo_async(width, depth, out_reg, module, seed):
    run(f"fifo_async_w{width}_d{depth}_o{out_reg}", "hce_fifo_async", module,
        {"Width": width, "Depth": depth, "OutReg": out_reg}, seed)


@pytest.mark.parametrize("data_width", SECDED_WIDTHS)
def test_secded(data_width, seed):
    run(f"secded_{data_width}", "hce_secded_tb", "cc_secded", {"DataWidth": data_width},
        seed, extra=("hce_secded_tb.sv",))


@pytest.mark.parametrize("depth,data_width,two_port", [(16, 32, 1), (32, 64, 0), (8, 128, 1),
                                                       (16, 144, 0), (64, 130, 1)])
def test_secded_ram(depth, data_width, two_port, seed):
    run(f"secded_ram_d{depth}_w{data_width}_p{two_port}", "hce_secded_ram", "cc_secded_ram",
        {"Depth": depth, "DataWidth": data_width, "TwoPort": two_port}, seed)


@pytest.mark.parametrize("depth,width", [(16, 8), (100, 33), (512, 72)])
def test_ram_1p(depth, width, seed):
    run(f"ram_1p_d{depth}_w{width}", "hce_ram_1p", "cc_ram_1p", {"Depth": depth, "Width": width},
        seed)


@pytest.mark.parametrize("depth,width", [(16, 8), (100, 33), (512, 72)])
def test_ram_2p(depth, width, seed):
    run(f"ram_2p_d{depth}_w{width}", "hce_ram_2p", "cc_ram_2p", {"Depth": depth, "Width": width},
        seed)


# The ASAP7 macro variant of the RAM wrappers (HCE_ASAP7_MACROS) on the macro models of
# dv/macros: arrays over 4,096 bits, tiled in width and in depth.
@pytest.mark.parametrize("depth,width", [(512, 72), (256, 130), (1024, 66)])
def test_ram_1p_macros(depth, width, seed):
    run(f"ram_1p_macro_d{depth}_w{width}", "hce_ram_1p", "cc_ram_1p",
        {"Depth": depth, "Width": width}, seed, macros=True)


@pytest.mark.parametrize("depth,width", [(64, 130), (32, 144), (256, 66)])
def test_ram_2p_macros(depth, width, seed):
    run(f"ram_2p_macro_d{depth}_w{width}", "hce_ram_2p", "cc_ram_2p",
        {"Depth": depth, "Width": width}, seed, macros=True)


@pytest.mark.parametrize("width,depth,fall", [(8, 2, 0), (12, 3, 0), (16, 5, 0), (32, 8, 0),
                                              (8, 2, 1), (16, 5, 1)])
def test_fifo_sync(width, depth, fall, seed):
    run(f"fifo_sync_w{width}_d{depth}_f{fall}", "hce_fifo_sync", "cc_fifo_sync",
        {"Width": width, "Depth": depth, "FallThrough": fall}, seed)


@pytest.mark.parametrize("n", [1, 2, 3, 5, 8, 16])
def test_arb_rr(n, seed):
    run(f"arb_rr_n{n}", "hce_arb_rr", "cc_arb_rr", {"N": n}, seed)


@pytest.mark.parametrize("n,weight_w", [(2, 4), (3, 8), (5, 8)])
def test_arb_wrr(n, weight_w, seed):
    run(f"arb_wrr_n{n}_w{weight_w}", "hce_arb_wrr", "cc_arb_wrr", {"N": n, "WeightW": weight_w},
        seed)


# Weights written during turns: N 2 and 8 with 8-bit weights are the queue arbiter's at
# Secure-boot and Datacenter-RoT; N 3 with 2-bit weights reaches weights at and below the acks
# already used in almost every turn.
@pytest.mark.parametrize("n,weight_w", [(2, 8), (3, 2), (8, 8)])
def test_arb_wrr_weight(n, weight_w, seed):
    run(f"arb_wrr_n{n}_w{weight_w}", "hce_arb_wrr", "cc_arb_wrr_weight",
        {"N": n, "WeightW": weight_w}, seed)


@pytest.mark.parametrize("max_credits", [1, 5, 16])
def test_credit_cnt(max_credits, seed):
    run(f"credit_cnt_{max_credits}", "hce_credit_cnt", "cc_credit_cnt",
        {"MaxCredits": max_credits}, seed)


@pytest.mark.parametrize("width", [1, 37])
def test_reg_slice(width, seed):
    run(f"reg_slice_w{width}", "hce_reg_slice", "cc_reg_slice", {"Width": width}, seed)


@pytest.mark.parametrize("width,reset_value", [(1, 0), (4, 5)])
def test_sync(width, reset_value, seed):
    run(f"sync_w{width}_r{reset_value}", "hce_sync_tb", "cc_sync",
        {"Width": width, "ResetValue": reset_value}, seed, extra=("hce_sync_tb.sv",))


@pytest.mark.parametrize("module", ["cc_pulse_sync", "cc_pulse_sync_burst",
                                    "cc_pulse_sync_reset", "cc_pulse_sync_src_wait"])
def test_pulse_sync(module, seed):
    run("pulse_sync", "hce_pulse_sync", module, {}, seed)


def test_clk_gate(seed):
    run("clk_gate", "hce_clk_gate", "cc_clk_gate", {}, seed)
