"""Simulate the synthesized Secure-boot netlist of hce_top in Icarus with cocotb (make netlist-sim).

Usage: run_netlist.py NETLIST. NETLIST is the flow's synthesized netlist (make synth:
build/syn_top/secure_boot/results/asap7/hce_top_secure_boot/base/1_2_yosys.v). It is compiled
with the ASAP7 standard-cell models of the flow's platform ($FLOW_HOME/platforms/asap7/verilog/
stdcell: the *RVT*.v files and empty.v) and the project's behavioural RAM macro models
(dv/macros/macros.f), and runs the two tests of the cocotb module grp_netlist, each in a
simulation of its own: the reset check from X, and one 64-byte SHA-256 job
(dv/netlist/tc_netlist_*.py). Build and simulations go to build/netlist_sim/ (a log and a
folder per test). Exit status 1 when a file is missing, the build fails, or a test fails or
does not run. HCE_SEED picks the testbench seed (default 1).
"""

import os
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.path[:0] = [str(HERE), str(ROOT / "dv" / "top"), str(ROOT / "dv" / "model"), str(ROOT / "dv")]

import hce_sim  # noqa: E402  (file lists)
from cocotb_tools.runner import get_results, get_runner  # noqa: E402

BUILD = ROOT / "build" / "netlist_sim"
# grp_netlist's tests, each in a simulation of its own (the reset check from the all-X start).
CASES = ("HceNetlistResetTest", "HceNetlistSha256Test")


def fail(text):
    print(f"netlist-sim: FAIL: {text}", flush=True)
    sys.exit(1)


def cell_models():
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        fail("FLOW_HOME is not set (the OpenROAD flow's folder, for the ASAP7 cell models)")
    cells = Path(flow) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(cells.glob("*RVT*.v")) + [cells / "empty.v"]
    if len(models) < 2 or not all(m.is_file() for m in models):
        fail(f"ASAP7 cell models missing in {cells}")
    return models


def main():
    if len(sys.argv) != 2:
        fail("usage: run_netlist.py NETLIST")
    netlist = Path(sys.argv[1]).resolve()
    if not netlist.is_file():
        fail(f"no synthesized netlist at {netlist}: run make synth first, or name one with "
             f"NETLIST=<path>")
    seed = os.environ.get("HCE_SEED", "1")
    sources = [netlist, *cell_models(), *hce_sim.read_filelist("dv/macros/macros.f")]
    runner = get_runner("icarus")
    BUILD.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    try:
        runner.build(sources=sources, hdl_toplevel="hce_top", build_dir=BUILD, always=True,
                     timescale=("1ns", "1ps"), log_file=BUILD / "build.log")
    except Exception as exc:  # the compiler's messages are in build.log
        fail(f"Icarus build failed ({exc}); see {BUILD / 'build.log'}")
    print(f"netlist-sim: {netlist} built in {time.monotonic() - start:.0f} s; HCE_SEED={seed}",
          flush=True)
    failed_cases = []
    for case in CASES:
        start = time.monotonic()
        log = BUILD / f"{case}.log"
        results = runner.test(test_module="grp_netlist", hdl_toplevel="hce_top",
                              hdl_toplevel_lang="verilog", build_dir=BUILD,
                              test_dir=BUILD / case, testcase=case, log_file=log,
                              extra_env={"HCE_CONFIG": "1", "HCE_SEED": seed,
                                         "HCE_NETLIST": str(netlist)})
        for line in log.read_text(errors="replace").splitlines():
            if line.startswith("HceNetlist") or "Error" in line or "FAIL" in line:
                print(line)
        try:
            tests, failed = get_results(Path(results))
        except Exception as exc:
            tests, failed = 0, 0
            print(f"netlist-sim: {case}: no readable results ({exc})")
        ok = tests == 1 and failed == 0
        print(f"netlist-sim: {case}: {'passed' if ok else 'FAILED'} in "
              f"{time.monotonic() - start:.0f} s (log {log})", flush=True)
        if not ok:
            failed_cases.append(case)
    if failed_cases:
        fail(f"{', '.join(failed_cases)} did not pass")
    print("netlist-sim: PASS")


if __name__ == "__main__":
    main()
