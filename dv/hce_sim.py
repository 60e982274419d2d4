"""Build and run one cocotb simulation on Verilator for the Abacus-HCE tests.

Every pytest file under dv/ calls run() once per simulation. Sources come from the rtl/ and dv/
file lists (.f, one path per line relative to the repository root, '#' comments). A simulation
whose results file reports a failure, or that reports no test at all, raises AssertionError.
"""

from pathlib import Path
import os

from cocotb_tools.runner import get_runner, get_results

ROOT = Path(__file__).resolve().parent.parent
# HCE_BUILD_DIR moves every build (one folder per simulation) elsewhere, so that two runs of
# the suite on one checkout do not share build folders.
BUILD = Path(os.environ.get("HCE_BUILD_DIR", str(ROOT / "build"))).resolve()


def read_filelist(*lists):
    """Return the absolute source paths named in the given file lists, in order, once each."""
    paths = []
    for name in lists:
        for line in (ROOT / name).read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            if line.startswith("-f "):
                for path in read_filelist(line[3:].strip()):
                    if path not in paths:
                        paths.append(path)
                continue
            path = str(ROOT / line)
            if path not in paths:
                paths.append(path)
    return paths


def run(name, toplevel, sources, test_module, parameters=None, defines=None, seed=1,
        build_args=None, plusargs=None, testcase=None, extra_env=None):
    """Build `toplevel` from `sources` into build/<name> and run cocotb `test_module` on it.

    `sources` are absolute paths (see read_filelist). `test_module` is importable from the
    directory of the calling test (dv/<unit>/), which is put on PYTHONPATH together with dv/.
    """
    build_dir = BUILD / name
    runner = get_runner("verilator")
    args = [
        "-Wno-fatal",
        "--x-assign", "unique",
        "--x-initial", "unique",
        "-Wno-DECLFILENAME",
        "-Wno-UNUSEDSIGNAL",
        "-Wno-UNUSEDPARAM",
        "-j", "4",
    ]
    runner.build(
        sources=sources,
        includes=[str(ROOT / "rtl" / "pkg")],
        hdl_toplevel=toplevel,
        parameters=parameters or {},
        defines=defines or {},
        build_args=args + list(build_args or []),
        build_dir=build_dir,
        always=False,
        timescale=("1ns", "1ps"),
    )
    env = {"PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(Path(test_module_dir()))])}
    env.update(extra_env or {})
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"] + list(plusargs or []),
        testcase=testcase,
        build_dir=build_dir,
        test_dir=build_dir,
        extra_env=env,
        results_xml=str(build_dir / f"results_{test_module}.xml"),
    )
    tests, fails = get_results(Path(results))
    assert tests > 0, f"{name}: no cocotb test ran"
    assert fails == 0, f"{name}: {fails} of {tests} cocotb tests failed"


def test_module_dir():
    """Directory of the pytest file that called run(), found from the call stack."""
    import inspect
    for frame in inspect.stack():
        path = Path(frame.filename).resolve()
        if path.name.startswith("test_") and path.parent != Path(__file__).resolve().parent:
            return path.parent
    return Path.cwd()
