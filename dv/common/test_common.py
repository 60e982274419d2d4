"""Unit tests of the common cells: one simulation per cell and parameter set.

Each simulation builds the cell (or a small test wrapper from dv/common/) with the common-cell
file list and the bound checkers of dv/assert/assert.f, and runs one cocotb module from this
folder. Run: .venv/bin/python -m pytest -q dv/common
"""

import os

import pytest

import hce_sim

HERE = os.path.dirname(os.path.abspath(__file__))


def sources(*extra):
    """The package, the common cells, the bound checkers, then any test wrapper."""
    return (hce_sim.read_filelist("rtl/pkg/pkg.f", "rtl/common/common.f", "dv/assert/assert.f")
            + [os.path.join(HERE, name) for name in extra])


def run(name, toplevel, module, parameters, extra=(), seed=1):
    env = {f"HCE_P_{k}": str(v) for k, v in parameters.items()}
    hce_sim.run(f"common/{name}", toplevel, sources(*extra), module, parameters=parameters,
                seed=seed, extra_env=env)


@pytest.mark.parametrize("width,depth", [(16, 4), (16, 8), (24, 16)])
def test_fifo_async(width, depth):
    run(f"fifo_async_w{width}_d{depth}", "hce_fifo_async", "cc_fifo_async",
        {"Width": width, "Depth": depth})


@pytest.mark.parametrize("data_width", [32, 64, 128])
def test_secded(data_width):
    run(f"secded_{data_width}", "hce_secded_tb", "cc_secded", {"DataWidth": data_width},
        extra=("hce_secded_tb.sv",))


@pytest.mark.parametrize("depth,data_width,two_port", [(16, 32, 1), (32, 64, 0), (8, 128, 1)])
def test_secded_ram(depth, data_width, two_port):
    run(f"secded_ram_d{depth}_w{data_width}_p{two_port}", "hce_secded_ram", "cc_secded_ram",
        {"Depth": depth, "DataWidth": data_width, "TwoPort": two_port})


@pytest.mark.parametrize("width,depth", [(8, 2), (12, 3), (16, 5), (32, 8)])
def test_fifo_sync(width, depth):
    run(f"fifo_sync_w{width}_d{depth}", "hce_fifo_sync", "cc_fifo_sync",
        {"Width": width, "Depth": depth})


@pytest.mark.parametrize("n", [2, 3, 5, 8])
def test_arb_rr(n):
    run(f"arb_rr_n{n}", "hce_arb_rr", "cc_arb_rr", {"N": n})


@pytest.mark.parametrize("n,weight_w", [(2, 4), (3, 8), (5, 8)])
def test_arb_wrr(n, weight_w):
    run(f"arb_wrr_n{n}_w{weight_w}", "hce_arb_wrr", "cc_arb_wrr", {"N": n, "WeightW": weight_w})


@pytest.mark.parametrize("max_credits", [1, 5, 16])
def test_credit_cnt(max_credits):
    run(f"credit_cnt_{max_credits}", "hce_credit_cnt", "cc_credit_cnt",
        {"MaxCredits": max_credits})


@pytest.mark.parametrize("width", [1, 37])
def test_reg_slice(width):
    run(f"reg_slice_w{width}", "hce_reg_slice", "cc_reg_slice", {"Width": width})


@pytest.mark.parametrize("width,reset_value", [(1, 0), (4, 5)])
def test_sync(width, reset_value):
    run(f"sync_w{width}_r{reset_value}", "hce_sync_tb", "cc_sync",
        {"Width": width, "ResetValue": reset_value}, extra=("hce_sync_tb.sv",))
