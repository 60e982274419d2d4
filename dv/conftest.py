"""pytest set-up shared by every test under dv/: seeds, wall-clock limits and test order.

Seeds: a test that takes a `seed` argument is a random test; it runs once per seed of
hce_sim.suite_seeds(): seed 1 in `make test`, every seed of CI_SEEDS in `make test-full`
(HCE_SUITE=full), or the seeds of HCE_SEED (one seed or a comma-separated list) when that is
set, to repeat a run: every simulation prints the seed it ran with, and a failure names it.
The top-level tests choose their seeds per group (dv/top/test_top.py).

Builds: the controlling process holds a make jobserver that all builds share (dv/hce_sim.py),
one compiler job per core in all.

Wall-clock limit: every test fails after TEST_TIMEOUT_S seconds (pytest-timeout), which covers
waiting for a shared build and the simulation; hce_sim also kills a simulation that runs past
its own limit. The cycle watchdogs of the tests catch a hang of the design first.

Order: tests run in parallel workers (pytest-xdist) under this file's scheduler, which keeps
the items of one simulation (dv/top: one item per case, its `xdist_group` mark) on one worker
together, in order; each worker holds one simulation and one queued. The first two
simulations of every build are sent out first, the longest builds first (hce_top, then the
engine, then the common cells), so that all builds start at once; then the other simulations
in the reverse order, so that the ones whose build is done come first; then the tests that
build nothing. Within a build the simulations keep their module's order (the longest first).
A test module gives its tier (HCE_TIER: lower starts earlier) and, through hce_build(item),
the build each of its tests uses.
"""

import os
import re
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

import hce_sim  # noqa: E402

# Wall-clock limit of one test: the longest build under load (about 9 minutes for hce_top on
# a machine loaded four times over) and the simulation's own limit, with margin.
TEST_TIMEOUT_S = 1800

_JOBSERVER = []


def pytest_configure(config):
    """The controlling process (not an xdist worker) starts the builds' shared jobserver; with
    xdist it keeps the order set here (no reordering of the scheduler's work units)."""
    if hasattr(config, "workerinput"):
        return
    if getattr(config.option, "numprocesses", None):
        config.option.loadscopereorder = False
    if "HCE_JOBSERVER" not in os.environ:
        _JOBSERVER.append(hce_sim.start_jobserver(hce_sim.BUILD))


# A top-level item's node id: test_top[<group>-<config>-s<seed>-<case>]; its simulation is
# everything before the case.
_TOP_ITEM_RE = re.compile(r"::test_top\[([a-z0-9_]+-[a-z_]+-s\d+)-\w+\]$")


def _scope(nodeid):
    """The work unit of an item for xdist: its simulation, else the item alone."""
    match = _TOP_ITEM_RE.search(nodeid)
    return f"top:{match.group(1)}" if match else nodeid


def pytest_xdist_make_scheduler(config, log):
    """xdist's scheduler with one work unit per simulation: every item of one top-level
    simulation goes to one worker, in order, whatever `--dist` says. (xdist's own loadgroup
    mode names the group in the node id, which pytest 9 no longer lets it change.)"""
    from xdist.scheduler import LoadScopeScheduling

    class HceSimScheduling(LoadScopeScheduling):
        def _split_scope(self, nodeid):
            return _scope(nodeid)

    return HceSimScheduling(config, log)


def pytest_sessionfinish(session, exitstatus):
    """After a session that ran a top-level simulation, the controlling process writes the
    cover-point report of the bound checkers (dv/top/hce_cover_report.py); a report that cannot
    be made fails the session."""
    if hasattr(session.config, "workerinput"):
        return
    reporter = session.config.pluginmanager.get_plugin("terminalreporter")
    stats = reporter.stats if reporter is not None else {}
    ran_top = any("test_top.py::test_top[" in getattr(report, "nodeid", "")
                  for key in ("passed", "failed", "xfailed", "xpassed", "error")
                  for report in stats.get(key, []))
    if not ran_top:
        return
    import subprocess
    sys.path.insert(0, str(Path(__file__).resolve().parent / "top"))
    from hce_cover_report import write_report
    try:
        reporter.write_line(f"cover report: {write_report(hce_sim.BUILD)}")
    except (RuntimeError, OSError, ValueError, subprocess.CalledProcessError) as exc:
        reporter.write_line(f"cover report failed: {exc}")
        session.exitstatus = 1


def pytest_unconfigure(config):
    for fd in _JOBSERVER:
        os.close(fd)
        Path(os.environ.pop("HCE_JOBSERVER")).unlink(missing_ok=True)


def pytest_generate_tests(metafunc):
    if "seed" in metafunc.fixturenames:
        seeds = hce_sim.suite_seeds()
        metafunc.parametrize("seed", seeds, ids=[f"seed{s}" for s in seeds])


def _tier(item):
    return getattr(item.module, "HCE_TIER", 9)


def _build_of(item):
    """The build an item uses, from its module's hce_build(item); None for no build."""
    fn = getattr(item.module, "hce_build", None)
    return fn(item) if fn else None


def _sim_of(item):
    """The simulation an item belongs to: its xdist_group name, else the item itself."""
    mark = item.get_closest_marker("xdist_group")
    if mark is not None:
        return mark.args[0] if mark.args else mark.kwargs.get("name")
    return item.nodeid


def pytest_collection_modifyitems(config, items):
    builds = {}
    rest = []
    for item in items:
        item.add_marker(pytest.mark.timeout(TEST_TIMEOUT_S))
        build = _build_of(item)
        # One unit per simulation: its items stay together and in order.
        units = rest if build is None else builds.setdefault(build, [])
        sim = _sim_of(item)
        if units and units[-1][0] == sim:
            units[-1][1].append(item)
        else:
            units.append((sim, [item]))
    # pytest-xdist hands each worker two consecutive simulations at the start: the first two
    # of a build go together, so that the worker that builds also runs the build's next
    # simulation instead of a second worker waiting for the build's lock. The other
    # simulations follow the shortest builds first: a worker that takes a simulation of a
    # build still running waits for it, idle.
    firsts, later = [], []
    for units in sorted(builds.values(), key=lambda units: _tier(units[0][1][0])):
        firsts += units[:2]
        later += units[2:]
    ordered = firsts + sorted(later, key=lambda unit: -_tier(unit[1][0])) + rest
    items[:] = [item for _, unit in ordered for item in unit]


def pytest_terminal_summary(terminalreporter):
    """Repeat every PERF line that a test recorded, sorted, also under pytest -q: of passed,
    failed, expected-failed and unexpectedly passed items alike."""
    lines = []
    for key in ("passed", "failed", "xfailed", "xpassed"):
        for report in terminalreporter.stats.get(key, []):
            if report.when == "call":
                lines += [value for name, value in report.user_properties if name == "perf"]
    if lines:
        terminalreporter.write_sep("-", "performance")
        for line in sorted(lines):
            terminalreporter.write_line(line)
