"""Build and run cocotb simulations on Verilator for the Abacus-HCE tests.

Every pytest file under dv/ calls run() once per simulation. Sources come from the rtl/ and dv/
file lists (.f, one path per line relative to the repository root, '#' comments).

Builds: one folder per DUT and configuration, build/<name>, built once and shared by every
simulation of it. A build holds an exclusive lock on <name>.lock, so that parallel pytest
workers never build one folder twice at once; a later caller finds the stamp of an identical
build (same command, same source contents) and reuses it. Verilator is called directly rather
than through cocotb's runner, which marks every signal public (--public-flat-rw): here only the
top module's own signals (its ports among them) and the internal signals a test names
(`public`) are public, so that Verilator optimizes the rest, and only the top module's inputs
are writable. The C++ is split into many small files, compiled on all cores at once, through
ccache where it is installed (its folder: CCACHE_DIR, default $TMPDIR/hce-ccache) and by the
compiler alone where it is not.

Simulations: each runs in its own folder build/<name>/<module>_s<seed>, so that simulations of
one build run in parallel. A simulation over its wall-clock limit is killed and fails. A bound
checker that fails stops its simulation ($stop): the cocotb test that was running fails with the
checker's message, and the tests of the module that had not run yet are run again in a new
simulation, so that one failure does not hide the results of the others. A simulation that
reports no test, an unparsed results file or a test that did not run fails.
"""

from pathlib import Path
import fcntl
import hashlib
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ET

import hce_sampled_check

ROOT = Path(__file__).resolve().parent.parent
# HCE_COVERAGE=1: the coverage build of `make coverage`. Every model is built with Verilator's
# line and branch coverage (--coverage-line) and the checkers' cover points (--coverage-user),
# counted per module over its instances (a build's --coverage-per-instance is dropped), under
# the control file COVERAGE_VLT, which turns line coverage off outside the RTL (checkers,
# test wrappers, RAM models) and lists the RTL's exclusions, each with its reason. Its builds
# go to build/coverage, apart from the plain builds, and every simulation writes its own count
# file (coverage.dat in its run folder, one per attempt).
COVERAGE = os.environ.get("HCE_COVERAGE", "").strip() not in ("", "0")
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
COVERAGE_VLT = ROOT / "dv" / "coverage" / "exclusions.vlt"
COVERAGE_FILE = "+verilator+coverage+file+"
# HCE_BUILD_DIR moves every build (one folder per DUT and configuration) elsewhere, so that two
# runs of the suite on one checkout do not share build folders.
BUILD = Path(os.environ.get("HCE_BUILD_DIR", str(ROOT / "build" / "coverage" if COVERAGE
                                                 else ROOT / "build"))).resolve()
# Compiler jobs at once: one per core, shared by all builds of a pytest session through one
# GNU make jobserver (start_jobserver; HCE_JOBSERVER names its FIFO), so that parallel builds
# do not oversubscribe the cores; a build outside a session has these jobs alone.
JOBS = int(os.environ.get("HCE_BUILD_JOBS", str(len(os.sched_getaffinity(0)))))
# ccache's folder: in TMPDIR, so that every checkout and CI run on the machine shares it.
CCACHE_DIR = Path(os.environ.get("CCACHE_DIR",
                                 str(Path(os.environ.get("TMPDIR", "/tmp")) / "hce-ccache")))
# ccache is used where it is installed (HCE_CCACHE=0 turns it off); without it every build
# compiles all of its C++.
HAVE_CCACHE = (shutil.which("ccache") is not None
               and os.environ.get("HCE_CCACHE", "1").strip() != "0")
# C++ optimization of the model's hot code (HCE_OPT_FAST): Verilator's default -Os. Measured
# on hce_top Secure-boot (CPU time of the build and of three simulations): -O1 builds in 9 %
# less time than -Os and simulates 16 to 53 % slower, -O0 builds in 35 % less and simulates
# more than twice as slow; with a dozen or more simulations per build, -Os costs the least.
OPT_FAST = os.environ.get("HCE_OPT_FAST", "-Os")
# Statements per generated C++ file, so that the compiler jobs are short and many.
OUTPUT_SPLIT = "4000"
# Wall-clock limit of one simulation in seconds (HCE_SIM_TIMEOUT); the cycle watchdogs of the
# tests catch a hang first, this catches a simulator or Python loop that no longer advances
# simulated time.
SIM_TIMEOUT = float(os.environ.get("HCE_SIM_TIMEOUT", "600"))
# Seeds of every random test in `make test-full` (HCE_SUITE=full); `make test` runs seed 1.
# Seed 1 is each test's original stimulus.
CI_SEEDS = (1, 2, 3)
# Wall-clock limit of one build step (Verilator, or the C++ compiler).
BUILD_TIMEOUT = 1200

COMMON_ARGS = [
    "-Wno-fatal",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-Wno-DECLFILENAME",
    "-Wno-UNUSEDSIGNAL",
    "-Wno-UNUSEDPARAM",
    "--output-split", OUTPUT_SPLIT,
    "--output-split-cfuncs", OUTPUT_SPLIT,
    "--output-groups", "0",
]

# Verilator directives of every run of the design (lint and simulation builds).
SPLIT_VLT = ROOT / "lint" / "verilator_split.vlt"
# Names of the input ports of every top level the tests drive (the house style's suffixes).
INPUT_PORTS = ("*_i", "*_ni")

# A failing bound checker: Verilator prints "[<time>] %Error: <file>:<line>: Assertion failed in
# <scope>: <message>", then "%Error: <file>:<line>: Verilog $stop".
CHECKER_RE = re.compile(r"^.*%(?:Error|Fatal)\b.*$", re.M)
# The line of a test that starts: cocotb's "running <module>.<test> (<n>/<total>)" (shown at
# its INFO level only), or "HCE_CASE_START <test>", which the top-level tests print.
RUNNING_RE = re.compile(r"(?:running(?:\x1b\[[0-9;]*m)? (\S+) \(\d+/\d+\)|HCE_CASE_START (\S+))")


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


def _cocotb_config():
    import cocotb_tools.config
    return cocotb_tools.config


def _rel(path):
    """`path` relative to the repository root when it lies inside it, else absolute.

    Verilator writes the source names it was given into the C++ (assertion messages, coverage
    points): relative names make the generated files of two checkouts identical, so that
    ccache compiles them once for both (a CI clone reuses a developer's objects)."""
    path = Path(path).resolve()
    try:
        return str(path.relative_to(ROOT))
    except ValueError:
        return str(path)


def _public_vlt(toplevel, public):
    """Verilator control file: the top level's signals, and `public` as (module, signal).

    Only the top level's inputs (named *_i, *_ni) are writable; every other public signal is
    read-only. Verilator must assume that a writable signal changes whenever the testbench
    runs, so it evaluates all logic downstream of one at every evaluation (the input region):
    with the nets between units writable that was most of the design, twice per clock cycle."""
    lines = ["`verilator_config", f'public_flat_rd -module "{toplevel}" -var "*"']
    lines += [f'public_flat_rw -module "{toplevel}" -var "{var}"' for var in INPUT_PORTS]
    lines += [f'public_flat_rd -module "{mod}" -var "{var}"' for mod, var in public]
    return "\n".join(lines) + "\n"


def _ccache_env():
    """The build's environment; with ccache's settings where ccache is on PATH."""
    env = dict(os.environ)
    if not HAVE_CCACHE:
        return env
    env["CCACHE_DIR"] = str(CCACHE_DIR)
    # The same generated file compiled in two build folders is one cache entry.
    env.setdefault("CCACHE_BASEDIR", str(ROOT))
    # Verilator compiles the model against a precompiled header.
    env.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,"
                   "include_file_ctime")
    return env


def start_jobserver(folder):
    """Create the session's make jobserver: a FIFO in `folder` holding JOBS tokens, named in
    HCE_JOBSERVER for every build started from this process or its children. Returns the file
    descriptor that keeps the FIFO's tokens alive; close it at the end of the session."""
    folder.mkdir(parents=True, exist_ok=True)
    fifo = folder / f"jobserver.{os.getpid()}"
    fifo.unlink(missing_ok=True)
    os.mkfifo(fifo)
    fd = os.open(fifo, os.O_RDWR | os.O_NONBLOCK)
    # Every make also runs one job without a token.
    os.write(fd, b"+" * max(JOBS - 1, 0))
    os.environ["HCE_JOBSERVER"] = str(fifo)
    return fd


# The build on the suite's critical path (HCE_PRIORITY_BUILDS, build names, comma-separated):
# the Datacenter-RoT top model, the longest build, whose simulations come last. It compiles
# on all cores outside the shared jobserver, and every other build and every simulation runs
# at a lower scheduling priority (nice 10), so that while it builds it takes the cores and the
# rest fills what it leaves. Every command runs in a session of its own, and where the kernel
# groups the scheduling of each session (autogroup), the nice value of a process counts only
# inside its session: the session's own nice value (/proc/<pid>/autogroup) is set as well, or
# eight compile jobs of the priority build would share one session's CPU share against one
# share per simulation. Measured: on 8 cores beside the other builds its C++ took 464 s.
PRIORITY_BUILDS = frozenset(
    b for b in os.environ.get("HCE_PRIORITY_BUILDS", "top_datacenter_rot").split(",") if b)
NICE = ["nice", "-n", "10"]


def _make_env(priority=False):
    env = _ccache_env()
    fifo = os.environ.get("HCE_JOBSERVER")
    if priority:
        env["MAKEFLAGS"] = f" -j{JOBS}"
    elif fifo and Path(fifo).exists():
        env["MAKEFLAGS"] = f" -j{JOBS} --jobserver-auth=fifo:{fifo}"
    else:
        env["MAKEFLAGS"] = f" -j{JOBS}"
    return env


def _nice_session(pid):
    """Lower the scheduling weight of the session of `pid` where the kernel groups sessions
    (autogroup); without autogroup there is no such file and the process's nice value is
    enough. A scheduling hint only: a refused write changes no result."""
    try:
        Path(f"/proc/{pid}/autogroup").write_text(f"{NICE[2]}\n")
    except OSError:
        pass


def _call(cmd, cwd, log, env, timeout, nice=True):
    """Run `cmd` in its own process group with output to `log`; (exit code, timed out).

    `nice`: at the lower scheduling priority of everything but the priority build. The group
    is killed on a time-out and on any exception here (a pytest-timeout), so that no simulator
    or compiler outlives its test."""
    with open(log, "a") as fh:
        proc = subprocess.Popen((NICE if nice else []) + list(cmd), cwd=cwd, env=env,
                                stdout=fh, stderr=subprocess.STDOUT, start_new_session=True)
        if nice:
            _nice_session(proc.pid)
        try:
            return proc.wait(timeout=timeout), False
        except subprocess.TimeoutExpired:
            return None, True
        finally:
            if proc.poll() is None:
                os.killpg(proc.pid, signal.SIGKILL)
                proc.wait()


def build(name, toplevel, sources, parameters=None, defines=None, build_args=None, public=()):
    """Build `toplevel` from `sources` into build/<name> unless an identical build is there.

    `public` lists (module, signal pattern) pairs that a test reads below the top level.
    Returns the build folder.
    """
    build_dir = BUILD / name
    build_dir.mkdir(parents=True, exist_ok=True)
    config = _cocotb_config()
    vlt = build_dir / "public.vlt"
    cmd = ["verilator", "-cc", "--exe", "-Mdir", str(build_dir), "--top-module", toplevel,
           "--vpi", "--prefix", "Vtop", "-o", toplevel,
           "-LDFLAGS", f"-Wl,-rpath,{config.libs_dir} -L{config.libs_dir} "
           "-lcocotbvpi_verilator"]
    args = list(build_args or [])
    if COVERAGE:
        # Code coverage counts a module's points over all of its instances.
        args = [a for a in args if a != "--coverage-per-instance"] + COVERAGE_ARGS
    cmd += COMMON_ARGS + args
    cmd += ["--timescale", "1ns/1ps", f"-I{_rel(ROOT / 'rtl' / 'pkg')}"]
    cmd += [f"-D{k}={v}" for k, v in (defines or {}).items()]
    cmd += [f"-G{k}={v}" for k, v in (parameters or {}).items()]
    cmd += [_rel(vlt), _rel(SPLIT_VLT)] + ([_rel(COVERAGE_VLT)] if COVERAGE else [])
    cmd += [str(config.share_dir / "lib" / "verilator" / "verilator.cpp")]
    cmd += [_rel(s) for s in sources]
    make = ["make", "-s", "-C", str(build_dir), "-f", "Vtop.mk", "VM_TRACE=0",
            f"OBJCACHE={'ccache' if HAVE_CCACHE else ''}", f"OPT_FAST={OPT_FAST}"]
    vlt_text = _public_vlt(toplevel, public)
    digest = hashlib.sha256(json.dumps([cmd, make, vlt_text]).encode())
    controls = [SPLIT_VLT] + ([COVERAGE_VLT] if COVERAGE else [])
    for path in list(sources) + sorted((ROOT / "rtl" / "pkg").glob("*.sv*")) + controls:
        digest.update(Path(path).read_bytes())
    stamp = build_dir / "build.stamp"
    with open(BUILD / f"{name.replace('/', '_')}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        binary = build_dir / toplevel
        if binary.exists() and stamp.exists() and stamp.read_text() == digest.hexdigest():
            return build_dir
        stamp.unlink(missing_ok=True)
        vlt.write_text(vlt_text)
        log = build_dir / "build.log"
        log.write_text("")
        priority = name in PRIORITY_BUILDS
        env = _make_env(priority)
        times = []
        # Verilator runs in the repository root, where the source names are relative.
        for step, cwd in ((cmd, ROOT), (make, build_dir)):
            start = time.monotonic()
            code, timed_out = _call(step, cwd, log, env, BUILD_TIMEOUT, nice=not priority)
            times.append(time.monotonic() - start)
            if code != 0:
                why = f"over {BUILD_TIMEOUT} s" if timed_out else f"exit {code}"
                tail = "".join(log.read_text().splitlines(True)[-40:])
                raise AssertionError(f"{name}: build failed ({step[0]}, {why}), {log}:\n{tail}")
            if step is cmd:
                # No $sampled shadow copy of a large array (dv/hce_sampled_check.py).
                hce_sampled_check.check(build_dir)
        (build_dir / "build_time.txt").write_text(
            f"verilator {times[0]:.1f} s, C++ {times[1]:.1f} s\n")
        stamp.write_text(digest.hexdigest())
    return build_dir


def suite_seeds():
    """The seeds a random test runs: HCE_SEED (one seed or a comma-separated list) when set,
    else CI_SEEDS in the full suite (HCE_SUITE=full) and seed 1 in `make test`."""
    env = os.environ.get("HCE_SEED", "").strip()
    if env:
        return [int(s, 0) for s in env.split(",") if s.strip()]
    if os.environ.get("HCE_SUITE", "").strip() == "full":
        return list(CI_SEEDS)
    return [1]


def run_dir(name, test_module, seed):
    """Folder of one simulation: its results, log and the files its tests write."""
    return BUILD / name / f"{test_module}_s{seed}"


def _sim_env(toplevel, test_module, seed, sim_seed, test_filter, results, extra_env):
    import find_libpython
    config = _cocotb_config()
    env = dict(os.environ)
    env.update({
        "PATH": env.get("PATH", "") + os.pathsep + str(config.libs_dir),
        "PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(test_module_dir())] + sys.path),
        "PYGPI_PYTHON_BIN": sys.executable,
        "GPI_USERS": f"{find_libpython.find_libpython()};{config.pygpi_entry_point()}",
        "COCOTB_TOPLEVEL": toplevel,
        "COCOTB_TEST_MODULES": test_module,
        "TOPLEVEL_LANG": "verilog",
        "COCOTB_TRUST_INERTIAL_WRITES": "1",
        "COCOTB_RANDOM_SEED": str(sim_seed),
        "COCOTB_RESULTS_FILE": str(results),
        "HCE_SEED": str(seed),
    })
    # cocotb rewrites the assertions of every module the tests import (pytest's rewriting) and
    # compiles it: cached byte code, kept under the build folder rather than beside the
    # sources, saves that work at the start of every simulation after the first.
    env.pop("PYTHONDONTWRITEBYTECODE", None)
    env["PYTHONPYCACHEPREFIX"] = str(BUILD / "pycache")
    if test_filter:
        env["COCOTB_TEST_FILTER"] = test_filter
    env.update(extra_env or {})
    return env


def _results(path):
    """[(name, failure type, failure text)] in the order the tests ran; None for a pass."""
    out = []
    for case in ET.parse(path).getroot().iter("testcase"):
        fail = case.find("failure")
        if fail is None:
            fail = case.find("error")
        kind = text = None
        if fail is not None:
            kind = fail.get("type") or ""
            text = ((fail.get("message") or "") + (fail.text or "")).strip() or "failed"
        out.append((case.get("name"), kind, text))
    return out


def _simulate(build_dir, run_folder, toplevel, test_module, seed, sim_seed, plusargs, tests,
              extra_env, attempt):
    """One simulator process; returns (results, log text, timed out)."""
    results = run_folder / f"results_{attempt}.xml"
    log = run_folder / f"sim_{attempt}.log"
    results.unlink(missing_ok=True)
    test_filter = None
    if tests is not None:
        test_filter = r"\.(" + "|".join(re.escape(t) for t in tests) + ")$"
    env = _sim_env(toplevel, test_module, seed, sim_seed, test_filter, results, extra_env)
    cmd = [str(build_dir / toplevel), "+verilator+rand+reset+2", f"+verilator+seed+{sim_seed}"]
    cmd += list(plusargs or [])
    # Coverage counts: the file the plusargs name (the last one counts), else coverage.dat in
    # the coverage build; an attempt after the first writes a file of its own beside it.
    counts = [arg[len(COVERAGE_FILE):] for arg in cmd if arg.startswith(COVERAGE_FILE)]
    counts = counts[-1:] or (["coverage.dat"] if COVERAGE else [])
    if counts and attempt > 1:
        cmd.append(f"{COVERAGE_FILE}{Path(counts[0]).stem}_a{attempt}.dat")
    elif counts:
        cmd.append(COVERAGE_FILE + counts[0])
    log.write_text("")
    _, timed_out = _call(cmd, run_folder, log, env, SIM_TIMEOUT)
    text = log.read_text(errors="replace")
    got = _results(results) if results.exists() else None
    return got, text, timed_out


def run_cases(name, toplevel, sources, test_module, parameters=None, defines=None, seed=1,
              sim_seed=None, build_args=None, plusargs=None, testcase=None, extra_env=None,
              public=()):
    """Build `toplevel` into build/<name> (once) and run cocotb `test_module` on it.

    `sources` are absolute paths (see read_filelist). `test_module` is importable from the
    directory of the calling test (dv/<unit>/), which is put on PYTHONPATH together with dv/.
    `seed` is the test's seed, handed to the tests as HCE_SEED; `sim_seed` (default `seed`)
    seeds cocotb's random module and Verilator's random initial state. `testcase` (a name or a
    list) runs only those cocotb tests.
    Returns (folder, outcome): outcome maps each cocotb test's name, in the order they ran, to
    None for a pass or the failure text. A cocotb test named in `testcase` that did not run is
    in it with a failure text. Raises AssertionError when the build fails or when the
    simulation reports no test at all.
    """
    build_dir = build(name, toplevel, sources, parameters, defines, build_args, public)
    sim_seed = seed if sim_seed is None else sim_seed
    folder = run_dir(name, test_module, seed)
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    print(f"{name}: {test_module}, HCE_SEED={seed}, simulator seed {sim_seed}, in {folder}",
          flush=True)
    tests = list(testcase) if isinstance(testcase, (list, tuple)) else testcase
    if isinstance(tests, str):
        tests = [tests]
    wanted = list(tests or [])
    outcome = {}      # test name -> failure text or None, in the order the tests ran
    attempt = 0
    while True:
        attempt += 1
        got, text, timed_out = _simulate(build_dir, folder, toplevel, test_module, seed,
                                         sim_seed, plusargs, tests, extra_env, attempt)
        checker = [m.group(0).strip() for m in CHECKER_RE.finditer(text)]
        log = folder / f"sim_{attempt}.log"
        if got is None:
            # No results file: the simulator was killed at the wall-clock limit or crashed.
            # Every test not reported by an earlier attempt fails with the reason and the test
            # that was running (cocotb's "running" line).
            why = (f"wall-clock limit of {SIM_TIMEOUT:.0f} s reached, simulation killed"
                   if timed_out else "the simulation wrote no results file")
            running = ["".join(m) for m in RUNNING_RE.findall(text)]
            if running:
                why += f" while {running[-1].rsplit('.', 1)[-1]} ran"
            detail = "; ".join(checker)
            tail = "".join(text.splitlines(True)[-30:])
            if not outcome and not wanted:
                raise AssertionError(f"{name}/{test_module}: {why}; {log}:\n{detail}\n{tail}")
            for test in (tests or []):
                outcome.setdefault(test, f"not reported: {why} ({log})"
                                   + (f"; {detail}" if detail else ""))
            break
        stopped = None
        rest = []
        for test, kind, fail in got:
            short = test.rsplit(".", 1)[-1]
            if stopped is not None:
                rest.append(short)
                continue
            # cocotb fails the test that was running when the simulator stopped, and every
            # later one, with a SimFailure.
            if kind is not None and kind.endswith("SimFailure"):
                stopped = short
                reason = "; ".join(checker) if checker else fail
                if timed_out:
                    reason = f"wall-clock limit of {SIM_TIMEOUT:.0f} s reached; " + reason
                outcome[short] = f"simulation stopped: {reason}"
            else:
                outcome[short] = fail
        if stopped is None or not rest:
            break
        tests = rest
    for test in wanted:
        outcome.setdefault(test, "did not run (the simulation did not report it)")
    if not outcome:
        raise AssertionError(f"{name}/{test_module}: no cocotb test ran")
    return folder, outcome


def run(name, toplevel, sources, test_module, parameters=None, defines=None, seed=1,
        sim_seed=None, build_args=None, plusargs=None, testcase=None, extra_env=None,
        public=()):
    """run_cases(), and raise AssertionError naming every cocotb test that failed or did not
    run. Returns the simulation's folder."""
    folder, outcome = run_cases(name, toplevel, sources, test_module, parameters, defines,
                                seed, sim_seed, build_args, plusargs, testcase, extra_env,
                                public)
    failed = [t for t, fail in outcome.items() if fail is not None]
    summary = "\n".join(f"  {'FAIL' if fail else 'pass'} {t}" + (f": {fail}" if fail else "")
                        for t, fail in outcome.items())
    print(summary, flush=True)
    assert not failed, (f"{name}/{test_module} HCE_SEED={seed}: {len(failed)} of "
                        f"{len(outcome)} cocotb tests failed (logs in {folder}):\n{summary}")
    return folder


def test_module_dir():
    """Directory of the pytest file that called run(), found from the call stack."""
    import inspect
    for frame in inspect.stack():
        path = Path(frame.filename).resolve()
        if path.name.startswith("test_") and path.parent != Path(__file__).resolve().parent:
            return path.parent
    return Path.cwd()
