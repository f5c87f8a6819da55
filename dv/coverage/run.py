#!/usr/bin/env python3
"""Build a chosen set of tests in Verilator with line coverage, run them, and sum line and branch
coverage of the RTL per unit."""

import argparse
import concurrent.futures
import os
import resource
import shlex
import subprocess
import sys
import time
from pathlib import Path

COVERAGE_DIR = Path(__file__).resolve().parent
DV_DIR = COVERAGE_DIR.parent
REPO_DIR = DV_DIR.parent
sys.path.insert(0, str(DV_DIR))
import run_tests  # noqa: E402  (the test list reader and the top-level builds)

# Every unit bench run of the test list (named unit.*) and every test of this top-level build.
# A test in the known-issues list fails in the simulator, so it is left out.
TOP_LEVEL_BUILD = "mp"

# Verilator splits its C++ into small files and functions, so that no single compile needs
# much memory. Verilator otherwise concatenates its files into as many groups as there are
# compile jobs, which made two translation units of about 190 MB for the MP testbench.
VERILATOR_OPTIONS = ["--binary", "--timing", "--coverage-line", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                     "--output-split", "10000", "--output-split-cfuncs", "1000", "--output-groups", "0"]
# Every build keeps its module hierarchy (-fno-inline), so that instances of one module share
# their code, and is compiled without optimization. The fabric bench flattened and at -O1 took
# about 20 s of CPU time for each of its 679 C++ files.
COMPILE_OPTIONS = ["-fno-inline", "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]
UNIT_OPTIONS = COMPILE_OPTIONS

# The top-level testbench carries no coverage points of its own. It is built with BL2_TB_COV,
# the reduced tracker pool, which holds every unit and runs the same RTL lines. A unit bench
# reaches the RTL through paths under dv/, because its file list is read relative to itself, so
# the testbench pattern of coverage.vlt would switch its RTL off as well, and unit benches do
# without it.
TOP_LEVEL_OPTIONS = [str(COVERAGE_DIR / "coverage.vlt"), "-DBL2_TB_COV"] + COMPILE_OPTIONS

# Run-time options of single runs
# Verilator checks a disable iff condition only at the clock edge, where the standard cancels
# an attempt whenever the condition becomes true before the attempt ends. The bench's own reset
# pulse between two edges then fails a_loaded of bl2_lfc_pick_chk (see
# dv/tests/cases/disable_iff_pulse.sv), so this run has Verilator's assertions off. The bench's
# own model still checks every cycle, and the assertions run in make test.
RUN_OPTIONS = {"unit.lfc_pick": ["+verilator+noassert"]}

# The requirements' figure for lines and for branches, in percent
TARGET = 90.0

# Point kinds of the coverage data, as type and statement. A source line is any line in the
# span of a point of either kind, as verilator_coverage counts it. The body of a case item is a
# line point in the data, and it also counts as a branch.
LINE_KINDS = {("line", kind) for kind in ("block", "if", "elsif", "else", "case")}
BRANCH_KINDS = {("branch", kind) for kind in ("if", "else", "cond_then", "cond_else")} | {("line", "case")}


def build_key(test):
    kind = test["build"].split(":")
    if kind[0] == "unit":
        return f"{Path(kind[1]).stem}.{kind[2]}"
    if kind[0] == "script" or test["build"] not in run_tests.BUILDS:
        raise ValueError(f"{test['name']}: build {test['build']} has no Verilator view")
    return test["build"]


def build_argv(test, out_dir, jobs):
    kind = test["build"].split(":")
    argv = ["verilator"] + VERILATOR_OPTIONS + ["-j", str(jobs), "-Mdir", str(out_dir), "-o", "sim"]
    if kind[0] == "unit":
        # Verilator looks for a bench's included cases in the bench's own folder only when told.
        unit_list = REPO_DIR / kind[1]
        return argv + UNIT_OPTIONS + ["--top-module", kind[2], f"-I{unit_list.parent}", "-F", str(unit_list)]
    build = run_tests.BUILDS[test["build"]]
    argv += TOP_LEVEL_OPTIONS + ["--top-module", build["top"]] + [f"-D{name}" for name in build["defines"]]
    for path in [REPO_DIR / build["rtl"], REPO_DIR / run_tests.CHECKERS, DV_DIR / "tb" / build.get("tb", "tb.f")]:
        argv += ["-F", str(path)]
    return argv


def command_of(argv):
    """The build command without its compile job count, which does not change the result."""
    place = argv.index("-j")
    return shlex.join(argv[:place] + argv[place + 2:])


def up_to_date(out_dir, argv):
    """True when the simulation binary was built with this command and is newer than every
    source that Verilator read for it."""
    sim = out_dir / "sim"
    command = out_dir / "command.txt"
    depends = list(out_dir.glob("*__ver.d"))
    if not sim.exists() or not command.exists() or command.read_text() != command_of(argv) or len(depends) != 1:
        return False
    built = sim.stat().st_mtime
    sources = depends[0].read_text().replace("\\\n", " ").split(":", 1)[1].split()
    return all(Path(source).exists() and Path(source).stat().st_mtime < built for source in sources)


def build(key, test, work, jobs, reuse):
    out_dir = work / "build" / key
    log = work / "build" / f"{key}.log"
    out_dir.mkdir(parents=True, exist_ok=True)
    argv = build_argv(test, out_dir, jobs)
    if reuse and up_to_date(out_dir, argv):
        return key, True
    (out_dir / "command.txt").unlink(missing_ok=True)
    with open(log, "w") as out:
        done = subprocess.run(argv, cwd=REPO_DIR, stdout=out, stderr=subprocess.STDOUT)
    ok = done.returncode == 0 and (out_dir / "sim").exists()
    if ok:
        (out_dir / "command.txt").write_text(command_of(argv))
    return key, ok


def passed(test, lines, exit_code):
    kind = test["build"].split(":")
    if kind[0] == "unit":
        ok = any(l.strip().startswith(f"{kind[2]}: PASS") for l in lines)
        bad = any("FAIL" in l or "ERROR" in l for l in lines)
    else:
        ok = any(l.strip() == "TEST PASSED" for l in lines)
        bad = any(l.strip().startswith("TEST FAILED") for l in lines)
    return exit_code == 0 and ok and not bad


def run(test, work, timeout):
    run_dir = work / "run" / test["name"]
    run_dir.mkdir(parents=True, exist_ok=True)
    data = run_dir / "coverage.dat"
    if data.exists():
        data.unlink()
    sim = work / "build" / build_key(test) / "sim"
    plusargs = [f"+seed={test['seed']}", f"+verilator+seed+{test['seed']}"] + RUN_OPTIONS.get(test["name"], [])
    plusargs += test["plusargs"]
    if test["build"] in run_tests.BUILDS and not any(p.startswith("+TEST=") for p in plusargs):
        plusargs.insert(0, f"+TEST={test['name'].split('.')[0]}")
    try:
        done = subprocess.run([str(sim), f"+verilator+coverage+file+{data}"] + plusargs, cwd=run_dir,
                              stdout=subprocess.PIPE, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                              timeout=timeout, text=True, errors="replace")
    except subprocess.TimeoutExpired:
        return test, "time-out"
    (run_dir / "run.log").write_text(done.stdout)
    if not data.exists():
        return test, "no coverage data"
    return test, "passed" if passed(test, done.stdout.splitlines(), done.returncode) else "failed"


def unit_of(source):
    """The RTL unit of a source file, or None for testbench files and bound checkers."""
    path = Path(os.path.normpath(source))
    if not path.is_absolute():
        return None
    try:
        parts = path.relative_to(REPO_DIR).parts
    except ValueError:
        return None
    if len(parts) < 3 or parts[0] != "rtl" or path.name.endswith("_chk.sv"):
        return None
    return parts[1]


def spans(text):
    """Line numbers of a point's span, such as 375,434-438."""
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def summarize(data):
    """Source lines and branch points, found and hit, per unit from coverage data files.

    A point is counted once for its place in the source, hit when any instance in any run hit
    it, because the builds differ in instances and in the spelling of a file's path."""
    lines = {}
    branches = {}
    for path in data:
        for number, raw in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
            if raw.startswith("#") or not raw.strip():
                continue
            if not raw.startswith("C '") or "' " not in raw:
                raise ValueError(f"{path}:{number}: unparsed coverage line")
            body, count = raw[3:].rsplit("' ", 1)
            fields = dict(f.split("\x02", 1) for f in body.split("\x01")[1:])
            source = os.path.normpath(fields["f"])
            if unit_of(source) is None:
                continue
            hit = int(count) > 0
            kind = (fields["t"], fields["o"])
            if kind not in LINE_KINDS | BRANCH_KINDS:
                raise ValueError(f"{path}:{number}: unknown coverage point {kind[0]}/{kind[1]}")
            for line in spans(fields.get("S", fields["l"])):
                lines[(source, line)] = lines.get((source, line), False) or hit
            if kind in BRANCH_KINDS:
                key = (source, fields["l"], fields["n"], fields["o"], fields.get("S", ""))
                branches[key] = branches.get(key, False) or hit
    totals = {}
    for (source, _), hit in lines.items():
        counts = totals.setdefault(unit_of(source), [0, 0, 0, 0])
        counts[0] += 1
        counts[1] += hit
    for (source, *_), hit in branches.items():
        counts = totals.setdefault(unit_of(source), [0, 0, 0, 0])
        counts[2] += 1
        counts[3] += hit
    return totals


def percent(hit, found):
    return f"{100.0 * hit / found:5.1f}%" if found else "   n/a"


def merge(data, info):
    """Merge coverage data files into one lcov file; False when nothing could be merged."""
    if info.exists():
        info.unlink()
    return bool(data) and subprocess.run(["verilator_coverage", "--write-info", str(info)] + data,
                                         cwd=REPO_DIR).returncode == 0 and info.exists()


def table(title, totals, units):
    """Per-unit lines and branches, then the totals; returns the lines and the two total shares."""
    out = ["", title, "", f"  {'unit':8} {'lines':>15} {'':>7} {'branches':>15} {'':>7}"]
    sums = [0, 0, 0, 0]
    for unit in units:
        counts = totals.get(unit, [0, 0, 0, 0])
        sums = [a + b for a, b in zip(sums, counts)]
        found, hit, branches, taken = counts
        out.append(f"  {unit:8} {hit:7}/{found:<7} {percent(hit, found)} {taken:7}/{branches:<7} {percent(taken, branches)}")
    found, hit, branches, taken = sums
    out.append(f"  {'total':8} {hit:7}/{found:<7} {percent(hit, found)} {taken:7}/{branches:<7} {percent(taken, branches)}")
    line_share = 100.0 * hit / found if found else 0.0
    branch_share = 100.0 * taken / branches if branches else 0.0
    return out, line_share, branch_share


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", default=str(REPO_DIR / "build" / "coverage"))
    parser.add_argument("--jobs", type=int, default=max(1, min(4, (os.cpu_count() or 2) // 2)),
                        help="builds and runs at once")
    parser.add_argument("--build-jobs", type=int, default=2, help="compile jobs per build")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--reuse", action="store_true",
                        help="keep a build made by the same command and newer than its sources")
    parser.add_argument("--only", default="", help="comma-separated test names from the chosen set")
    parser.add_argument("--tests", default=str(DV_DIR / "tests" / "tests.txt"), help="test list to take the runs from")
    parser.add_argument("--known", default=str(DV_DIR / "known_issues.txt"), help="known issues, whose tests are left out")
    args = parser.parse_args()

    listed = {t["name"]: t for t in run_tests.read_tests(Path(args.tests))}
    known, _ = run_tests.read_known(Path(args.known))
    unit_runs = [t["name"] for t in listed.values() if t["build"].startswith("unit:") and t["name"].startswith("unit.")]
    top_runs = [t["name"] for t in listed.values() if t["build"] == TOP_LEVEL_BUILD]
    names = args.only.split(",") if args.only else [n for n in unit_runs + top_runs if n not in known]
    missing = [n for n in names if n not in listed]
    if missing:
        sys.exit(f"coverage: not in the test list: {', '.join(missing)}")
    tests = [listed[n] for n in names]
    work = Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()

    # BUILDS
    # The top-level build takes longest, so it starts first.
    builds = {}
    for test in sorted(tests, key=lambda t: t["build"].startswith("unit:")):
        builds.setdefault(build_key(test), test)
    status = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for key, ok in pool.map(lambda item: build(item[0], item[1], work, args.build_jobs, args.reuse),
                                 builds.items()):
            print(f"coverage: build {key} {'done' if ok else 'FAILED'}", flush=True)
            status[key] = ok

    # RUNS
    outcomes = {}
    runnable = [t for t in tests if status[build_key(t)]]
    for test in tests:
        if not status[build_key(test)]:
            outcomes[test["name"]] = "not built"
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, outcome in pool.map(lambda t: run(t, work, args.timeout), runnable):
            print(f"coverage: run {test['name']} {outcome}", flush=True)
            outcomes[test["name"]] = outcome

    # MERGE AND SUMMARY
    # Every run together, and the top-level runs alone, which exercise the design through its
    # ports only.
    data = sorted(str(p) for p in (work / "run").glob("*/coverage.dat") if p.parent.name in outcomes)
    top_level = {t["name"] for t in tests if t["build"] in run_tests.BUILDS}
    top_data = [d for d in data if Path(d).parent.name in top_level]
    merged = merge(data, work / "coverage.info")
    top_merged = merge(top_data, work / "top_level.info")
    units = sorted(p.name for p in (REPO_DIR / "rtl").iterdir() if p.is_dir() and p.name != "include")

    out = ["Line and branch coverage of the RTL in Verilator (make coverage), over these runs:", ""]
    for name in names:
        out.append(f"  {name:16} {outcomes.get(name, 'not run')}")
    shares = []
    if merged:
        lines, line_share, branch_share = table("Every run", summarize(data), units)
        out += lines
        shares += [line_share, branch_share]
    else:
        out += ["", "No coverage data could be merged."]
    if top_merged:
        lines, _, _ = table("Top-level runs alone", summarize(top_data), units)
        out += lines
    elif top_level:
        out += ["", "The top-level runs left no coverage data that could be merged."]
    out += ["", f"Target: {TARGET:.0f}% of lines and of branches over every run."]
    (work / "summary.txt").write_text("\n".join(out) + "\n")
    print("\n".join(out))

    # RUN TIME
    # CPU time and the largest process are of the builds and runs this script waited for.
    used = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"coverage: {time.monotonic() - start:.0f} s of wall time, {used.ru_utime + used.ru_stime:.0f} s of CPU time, "
          f"largest process {used.ru_maxrss / 1024:.0f} MB")

    failed = [n for n in names if outcomes.get(n) != "passed"]
    short = merged and min(shares) < TARGET
    if failed:
        print(f"coverage: {len(failed)} runs did not pass: {', '.join(failed)}")
    if short:
        print(f"coverage: below the target of {TARGET:.0f}%")
    return 1 if failed or not merged or short or (top_level and not top_merged) else 0


if __name__ == "__main__":
    sys.exit(main())
