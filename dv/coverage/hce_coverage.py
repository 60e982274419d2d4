"""Report of `make coverage`: the RTL's line and branch coverage and the test plan's cover points.

Run after the test suite under the coverage build (HCE_COVERAGE=1, dv/hce_sim.py). It merges
every simulation's count file under the build folder with verilator_coverage, writes lcov
trace files of its line points and its branch points (--filter-type, so that toggle and cover
points are not counted as branches) and adds them into one, summarizes it with lcov per unit
folder (rtl/<unit>) and in total, and writes an HTML view with genhtml. Lines are the lines of
Verilator's line and branch points, branches the arms of its branch points (if/else, ?:).
Exclusions are dv/coverage/exclusions.vlt, applied in the build (a coverage_off without its
reason fails here). Cover points: every checker and label of the test plan's "Cover points"
table, hit when some instance of that checker hit it in the checkers' cover report
(dv/top/hce_cover_report.py, written by the same session).
Fails when total line or branch coverage is under LIMIT, a listed cover point is not hit, or
any step cannot run (no count file, a missing tool, an unparsed summary or report).
Run: .venv/bin/python dv/coverage/hce_coverage.py [build folder, default build/coverage]
"""

import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
LIMIT = 90.0
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.vlt"
TESTPLAN = ROOT / "doc" / "testplan.rst"
LCOV_RC = ["--rc", "branch_coverage=1"]
KINDS = {"lines": "line", "branches": "branch"}
SUMMARY_RE = re.compile(r"^\s*(lines|branches)\.+: (?:([\d.]+)% \((\d+) of (\d+)|no data found)",
                        re.M)
COVER_RE = re.compile(r"^(HIT|NOT HIT)\s+\d+\s+(\S.*)\s+\((c_\w+), (\w+)\.sv:\d+\)$")


def run(cmd):
    """Run a tool from the repository root (the trace files name sources relative to it)."""
    done = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    if done.returncode != 0:
        raise RuntimeError(f"{' '.join(cmd[:3])} ... failed:\n{done.stdout}{done.stderr}")
    return done.stdout


def summary(info):
    """{'lines': (hit, total), 'branches': (hit, total)} of an lcov trace file."""
    found = {m.group(1): (int(m.group(3) or 0), int(m.group(4) or 0))
             for m in SUMMARY_RE.finditer(run(["lcov", "--summary", str(info)] + LCOV_RC))}
    if set(found) != {"lines", "branches"}:
        raise RuntimeError(f"lcov --summary {info}: no lines or branches figure")
    return found


def rate(hit, total):
    return 100.0 * hit / total if total else 100.0


def exclusions():
    """[(text, reason)] of the coverage_off lines; raises on one without a reason."""
    out = []
    for num, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if line.startswith("coverage_off"):
            text, _, reason = line.partition("//")
            if not reason.strip():
                raise RuntimeError(f"{EXCLUSIONS.name}:{num}: exclusion without a reason")
            out.append((text.strip(), reason.strip()))
    return out


def plan_points():
    """[(checker, label)] of the test plan's "Cover points" table."""
    text = TESTPLAN.read_text()
    start = text.index("\nCover points\n------------\n")
    rows = text[start:].split("\n\n")[2].splitlines()
    column = rows[0].index(" =") + 1
    points, checker = [], None
    for row in rows[1:]:
        if row.startswith("="):
            continue
        found = re.findall(r"``(hce_\w+_chk)``", row[:column])
        checker = found[0] if found else checker
        points += [(checker, label) for label in re.findall(r"``(c_\w+)``", row[column:])]
    if not points:
        raise RuntimeError(f"{TESTPLAN.name}: no cover point in its Cover points table")
    return points


def cover_points(build):
    """Lines on the test plan's cover points, and the ones not hit."""
    report = build / "cover_report.txt"
    if not report.exists():
        return [], [f"no cover report {report} (no top-level simulation ran)"]
    seen = {}
    for line in report.read_text().splitlines()[3:]:
        match = COVER_RE.match(line)
        if not match:
            raise RuntimeError(f"{report}: unparsed line: {line}")
        state, _, label, checker = match.groups()
        hits = seen.setdefault((checker, label), [0, 0])
        hits[0] += state == "HIT"
        hits[1] += 1
    lines, missing = [], []
    for point in plan_points():
        hit, total = seen.get(point, (0, 0))
        lines.append(f"  {'hit    ' if hit else 'NOT HIT'} {point[0]}.{point[1]}: "
                     f"{hit} of {total} instances")
        if not hit:
            missing.append(f"cover point not hit: {point[0]}.{point[1]}"
                           + ("" if total else " (not in the cover report)"))
    return lines, missing


def main(build):
    for tool in ("verilator_coverage", "lcov", "genhtml"):
        if shutil.which(tool) is None:
            raise RuntimeError(f"{tool} is not on PATH (lcov and genhtml: apt-get install lcov)")
    excluded = exclusions()
    out = build / "report"
    # Count files are in the simulations' run folders (<module>_s<seed>), not in the builds.
    counts = sorted(p for p in build.glob("**/*.dat")
                    if re.search(r"_s\d+$", p.parent.name) and out not in p.parents)
    if not counts:
        raise RuntimeError(f"no count file under {build}: run the tests with HCE_COVERAGE=1")
    shutil.rmtree(out, ignore_errors=True)
    out.mkdir(parents=True)
    merged = out / "merged.dat"
    run(["verilator_coverage", "--write", str(merged)] + [str(p) for p in counts])
    for kind in ("line", "branch"):
        run(["verilator_coverage", "--filter-type", kind, "--write-info",
             str(out / f"{kind}.info"), str(merged)])
    total = out / "rtl.info"
    run(["lcov", "-q", "-a", str(out / "line.info"), "-a", str(out / "branch.info"),
         "-o", str(total)] + LCOV_RC)
    run(["genhtml", "-q", "--branch-coverage", "-o", str(out / "html"), str(total)])
    units = sorted({Path(line[3:]).parts[1] for line in total.read_text().splitlines()
                    if line.startswith("SF:rtl/")})
    lines = [f"RTL coverage from {len(counts)} count files under {build} (limit {LIMIT:.0f} % "
             f"of lines and of branches; HTML view in {out / 'html'}).", "",
             f"{'unit':<16}{'lines':>22}{'branches':>22}"]
    for unit in units + ["total"]:
        info = total
        if unit != "total":
            info = out / f"{unit}.info"
            run(["lcov", "-q", "--extract", str(total), f"rtl/{unit}/*", "-o", str(info)]
                + LCOV_RC)
        got = summary(info)
        cells = [f"{rate(*got[k]):6.1f} % ({got[k][0]:>5}/{got[k][1]:>5})"
                 for k in KINDS]
        low = any(rate(*got[k]) < LIMIT for k in got)
        lines.append(f"{unit:<16}{cells[0]:>22}{cells[1]:>22}{'  under the limit' if low else ''}")
    short = [k for k in KINDS if rate(*got[k]) < LIMIT]
    lines += ["", f"Exclusions ({EXCLUSIONS.relative_to(ROOT)}):"]
    lines += [f"  {text}: {reason}" for text, reason in excluded]
    points, missing = cover_points(build)
    lines += ["", "Cover points of the test plan (hit in at least one instance):"] + points
    lines += [""]
    lines += [f"FAIL: {KINDS[k]} coverage {rate(*got[k]):.1f} % is under {LIMIT:.0f} %"
              for k in short]
    lines += [f"FAIL: {p}" for p in missing]
    if not short and not missing:
        lines.append("PASS: line and branch coverage at the limit or over, every cover point hit")
    (out / "coverage_report.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    print(f"coverage report: {out / 'coverage_report.txt'}")
    return 1 if short or missing else 0


if __name__ == "__main__":
    try:
        sys.exit(main(Path(sys.argv[1] if len(sys.argv) > 1 else ROOT / "build" / "coverage")
                      .resolve()))
    except (RuntimeError, OSError, ValueError, IndexError) as exc:
        print(f"coverage: {exc}", file=sys.stderr)
        sys.exit(1)
