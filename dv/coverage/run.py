#!/usr/bin/env python3
"""Build a chosen set of tests in Verilator with line coverage, run them, and sum line and branch
coverage of the RTL per unit."""

import argparse
import concurrent.futures
import os
import re
import shlex
import signal
import subprocess
import sys
import time
from pathlib import Path

COVERAGE_DIR = Path(__file__).resolve().parent
DV_DIR = COVERAGE_DIR.parent
REPO_DIR = DV_DIR.parent
sys.path.insert(0, str(DV_DIR))
import run_tests  # noqa: E402  (the test list reader and the top-level builds)

# Every unit bench run of the test list (named unit.*), and the top-level tests that run on the
# layout build: its own tests and the MP tests named in layout_tests.txt, which use only cores 0
# to 3 and die 1. A test in the known-issues list fails in the simulator, so it is left out.
TOP_LEVEL_BUILD = "layout"
LAYOUT_TESTS = COVERAGE_DIR / "layout_tests.txt"

# Verilator splits its C++ into small files and functions, so that no single compile needs
# much memory. Verilator otherwise concatenates its files into as many groups as there are
# compile jobs, which made two translation units of about 190 MB for the MP testbench. It
# writes the C++ only, and make compiles it in a second step, because Verilator's own process
# (2.4 GB for the MP testbench) would otherwise stay in memory through the whole compile.
VERILATOR_OPTIONS = ["--cc", "--exe", "--main", "--timing", "--coverage-line", "-Wno-fatal", "-Wno-lint",
                     "-Wno-style", "--output-split", "10000", "--output-split-cfuncs", "1000", "--output-groups", "0"]
# Every build keeps its module hierarchy (-fno-inline), so that instances of one module share
# their code, and is compiled without optimization. The fabric bench flattened and at -O1 took
# about 20 s of CPU time for each of its 679 C++ files.
COMPILE_OPTIONS = ["-fno-inline"]
MAKE_OPTIONS = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"]
UNIT_OPTIONS = COMPILE_OPTIONS

# The top-level testbench carries no coverage points of its own. It is the layout build with
# BL2_TB_COV, the reduced tracker pool, which holds every unit and runs the same RTL lines. A unit bench
# reaches the RTL through paths under dv/, because its file list is read relative to itself, so
# the testbench pattern of coverage.vlt would switch its RTL off as well, and unit benches do
# without it.
TOP_LEVEL_OPTIONS = [str(COVERAGE_DIR / "coverage.vlt"), "-DBL2_TB_COV"] + COMPILE_OPTIONS

# The test plan's cover points are covergroups bound into the die for the top-level builds only.
# Each bin is one point, and the bins of every instance of a covergroup are counted together.
COVER_POINTS = COVERAGE_DIR / "bl2_cover_points.sv"
COVER_EXCLUSIONS = COVERAGE_DIR / "cover_exclusions.txt"
TOP_LEVEL_OPTIONS += ["--coverage-user", str(COVER_POINTS)]

# Points of the test plan that no covergroup counts yet. Each fails the target until it has a bin.
NOT_COUNTED = {
    "local commands": "every command against every state of the local results table",
    "fabric responses": "every partial response rank, every combined code, every data source, NOTICE copies",
    "conflict rules": "each of the five rules, victim answered from the directory, victim chosen again",
    "fairness": "FV token passed, admission held (the FV entry time-out and the reject limit are log codes)",
    "resources full": "ingress queue, egress slots, XI slots, snoop queue, snoop trackers with the reserved ones "
                      "used, cast-out trackers, posted write buffer (DMA reads and writes in flight are counted)",
    "link": "nak repeat used, 64 messages unacknowledged, link init from each side (the error kinds and the ack "
            "time-out resend are log codes)",
    "cast-out": "installed, written to memory, rejected and retried, speculative read discarded",
}

# Run-time options of single runs
# Verilator checks a disable iff condition only at the clock edge, where the standard cancels
# an attempt whenever the condition becomes true before the attempt ends. The bench's own reset
# pulse between two edges then fails a_loaded of bl2_lfc_pick_chk (see
# dv/tests/cases/disable_iff_pulse.sv), so this run has Verilator's assertions off. The bench's
# own model still checks every cycle, and the assertions run in make test.
RUN_OPTIONS = {"unit.lfc_pick": ["+verilator+noassert"]}

# Unit bench runs that make coverage leaves out, each with its reason, which the summary prints.
# A name stands for the run of that name and for every run whose name continues it after a dot.
LEFT_OUT = {
    "unit.pipe": "Verilator's front end does not finish on the pipe bench (its lint alone ran over 15 minutes)",
    "unit.fabric": "the fabric bench's C++ compile (1,222 files of 255 MB, two dies of four slices) did not "
                   "finish in 25 minutes on the shared machine",
}


def left_out(name):
    return next((key for key in LEFT_OUT if name == key or name.startswith(key + ".")), None)

# The requirements' figure for lines and for branches, in percent
TARGET = 90.0

# Point kinds of the coverage data, as type and statement. A source line is any line in the
# span of a point of either kind, as verilator_coverage counts it. The body of a case item is a
# line point in the data, and it also counts as a branch.
LINE_KINDS = {("line", kind) for kind in ("block", "if", "elsif", "else", "case")}
BRANCH_KINDS = {("branch", kind) for kind in ("if", "else", "cond_then", "cond_else")} | {("line", "case")}


def measured(argv, cwd, out, timeout=None):
    """Run a command to its end, and return its exit code (None on a time-out), its CPU time
    with that of the processes it waited for, and its largest resident size in MB."""
    started = time.monotonic()
    child = subprocess.Popen(argv, cwd=cwd, stdout=out, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                             start_new_session=True)
    while True:
        pid, status, usage = os.wait4(child.pid, os.WNOHANG)
        if pid:
            break
        if timeout is not None and time.monotonic() - started > timeout:
            os.killpg(child.pid, signal.SIGKILL)
            pid, status, usage = os.wait4(child.pid, 0)
            return None, usage.ru_utime + usage.ru_stime, usage.ru_maxrss / 1024
        time.sleep(0.5)
    child.returncode = os.waitstatus_to_exitcode(status)
    return child.returncode, usage.ru_utime + usage.ru_stime, usage.ru_maxrss / 1024


def build_key(test):
    kind = test["build"].split(":")
    if kind[0] == "unit":
        return f"{Path(kind[1]).stem}.{kind[2]}"
    if kind[0] == "script" or test["build"] not in run_tests.BUILDS:
        raise ValueError(f"{test['name']}: build {test['build']} has no Verilator view")
    return test["build"]


def build_argv(test, out_dir):
    kind = test["build"].split(":")
    argv = ["verilator"] + VERILATOR_OPTIONS + ["-Mdir", str(out_dir), "-o", "sim"]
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
    """The Verilator command and the compile options, which together decide the build."""
    return shlex.join(argv + MAKE_OPTIONS)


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


def build(key, test, work, jobs, reuse, built_only=False):
    out_dir = work / "build" / key
    log = work / "build" / f"{key}.log"
    out_dir.mkdir(parents=True, exist_ok=True)
    argv = build_argv(test, out_dir)
    if (reuse or built_only) and up_to_date(out_dir, argv):
        return key, True, 0.0, 0.0
    if built_only:
        return key, False, 0.0, 0.0
    (out_dir / "command.txt").unlink(missing_ok=True)
    (out_dir / "sim").unlink(missing_ok=True)
    with open(log, "w") as out:
        code, cpu, largest = measured(argv, REPO_DIR, out)
        if code == 0:
            top = argv[argv.index("--top-module") + 1]
            out.flush()
            code, compile_cpu, compile_size = measured(["make", "-C", str(out_dir), "-f", f"V{top}.mk", "-j", str(jobs)] +
                                                       MAKE_OPTIONS, REPO_DIR, out)
            cpu += compile_cpu
            largest = max(largest, compile_size)
    ok = code == 0 and (out_dir / "sim").exists()
    if ok:
        (out_dir / "command.txt").write_text(command_of(argv))
    return key, ok, cpu, largest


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
    result = run_dir / "outcome.txt"
    data.unlink(missing_ok=True)
    result.unlink(missing_ok=True)
    sim = work / "build" / build_key(test) / "sim"
    plusargs = [f"+seed={test['seed']}", f"+verilator+seed+{test['seed']}"] + RUN_OPTIONS.get(test["name"], [])
    plusargs += test["plusargs"]
    if test["build"] in run_tests.BUILDS and not any(p.startswith("+TEST=") for p in plusargs):
        plusargs.insert(0, f"+TEST={test['name'].split('.')[0]}")
    log = run_dir / "run.log"
    with open(log, "w") as out:
        code, cpu, _ = measured([str(sim), f"+verilator+coverage+file+{data}"] + plusargs, run_dir, out, timeout)
    if code is None:
        outcome = "time-out"
    elif not data.exists():
        outcome = "no coverage data"
    else:
        outcome = "passed" if passed(test, log.read_text(errors="replace").splitlines(), code) else "failed"
    result.write_text(f"{outcome}\n{cpu:.0f}\n")
    return test, outcome, cpu


def earlier(test, work):
    """The outcome and CPU time of a run made by an earlier call in the same work folder."""
    result = work / "run" / test["name"] / "outcome.txt"
    if not result.exists():
        return test, "not run", 0.0
    outcome, cpu = result.read_text().splitlines()
    return test, outcome, float(cpu)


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


def read_exclusions(path):
    """Excluded constant functions as (source, first line, last line, reason), found by name in
    the source, so that the exclusion follows the function when the file is edited."""
    excluded = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split(None, 2)
        if len(fields) < 3:
            raise ValueError(f"{path}:{number}: expected 'file function reason'")
        source = REPO_DIR / fields[0]
        if not source.exists():
            raise ValueError(f"{path}:{number}: {fields[0]} is missing")
        text = source.read_text().splitlines()
        start = re.compile(rf"^\s*function\b.*\b{re.escape(fields[1])}\s*[;(]")
        first = next((i for i, line in enumerate(text, 1) if start.search(line)), None)
        last = next((i for i, line in enumerate(text, 1) if first and i > first and re.match(r"\s*endfunction\b", line)),
                    None)
        if first is None or last is None:
            raise ValueError(f"{path}:{number}: function {fields[1]} not found in {fields[0]}")
        excluded.append((os.path.normpath(str(source)), first, last, fields[2]))
    return excluded


def spans(text):
    """Line numbers of a point's span, such as 375,434-438."""
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def summarize(data, excluded=(), missed_path=None):
    """Source lines and branch points, found and hit, per unit from coverage data files.

    A point is counted once for its place in the source, hit when any instance in any run hit
    it, because the builds differ in instances and in the spelling of a file's path. A point
    that starts inside an excluded function is not counted. The source lines that no run hit
    are written to missed_path, when given."""
    lines = {}
    branches = {}
    dropped = set()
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
            if any(source == file and first <= int(fields["l"]) <= last for file, first, last, _ in excluded):
                dropped.add((source, fields["l"], fields["n"], fields["o"]))
                continue
            for line in spans(fields.get("S", fields["l"])):
                lines[(source, line)] = lines.get((source, line), False) or hit
            if kind in BRANCH_KINDS:
                key = (source, fields["l"], fields["n"], fields["o"], fields.get("S", ""))
                branches[key] = branches.get(key, False) or hit
    if missed_path:
        unhit = {}
        for (source, line), hit in lines.items():
            if not hit:
                unhit.setdefault(source, set()).add(line)
        report = [f"{os.path.relpath(source, REPO_DIR)}: {', '.join(str(l) for l in sorted(numbers))}"
                  for source, numbers in sorted(unhit.items())]
        missed_path.write_text("\n".join(report) + "\n")
    totals = {}
    for (source, _), hit in lines.items():
        counts = totals.setdefault(unit_of(source), [0, 0, 0, 0])
        counts[0] += 1
        counts[1] += hit
    for (source, *_), hit in branches.items():
        counts = totals.setdefault(unit_of(source), [0, 0, 0, 0])
        counts[2] += 1
        counts[3] += hit
    return totals, len(dropped)


def cover_bins():
    """The bins that the cover point file declares, as covergroup.coverpoint.bin."""
    bins = []
    group = point = None
    for raw in COVER_POINTS.read_text().splitlines():
        line = raw.strip()
        found = re.match(r"covergroup\s+(\w+)", line)
        if found:
            group = found.group(1)
        found = re.match(r"(\w+)\s*:\s*coverpoint\b", line)
        if found:
            point = found.group(1)
        bins += [f"{group}.{point}.{name}" for name in re.findall(r"\bbins\s+(\w+)\s*=", line)]
    if not bins:
        raise ValueError(f"{COVER_POINTS}: no bins found")
    return bins


def read_cover_exclusions(path):
    """Excluded bins as a map of bin to reason."""
    excluded = {}
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split(None, 1)
        if len(fields) < 2:
            raise ValueError(f"{path}:{number}: expected 'bin reason'")
        excluded[fields[0]] = fields[1]
    return excluded


def summarize_cover(data):
    """Hits per bin of the cover point file over the given coverage data files."""
    hits = {}
    for path in data:
        for number, raw in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
            if not raw.startswith("C '") or "t\x02covergroup" not in raw:
                continue
            body, count = raw[3:].rsplit("' ", 1)
            fields = dict(f.split("\x02", 1) for f in body.split("\x01")[1:])
            if os.path.normpath(fields.get("f", "")) != str(COVER_POINTS):
                continue
            hits[fields["h"]] = hits.get(fields["h"], 0) + int(count)
    return hits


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


def processors():
    """Processors this process may use, as nproc counts them."""
    return len(os.sched_getaffinity(0)) if hasattr(os, "sched_getaffinity") else (os.cpu_count() or 1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", default=str(REPO_DIR / "build" / "coverage"))
    parser.add_argument("--jobs", type=int, default=processors(), help="runs at once")
    parser.add_argument("--builds", type=int, default=1, help="builds at once")
    parser.add_argument("--build-jobs", type=int, default=min(3, processors()), help="compile jobs per build")
    parser.add_argument("--timeout", type=int, default=1800, help="limit of one run in seconds")
    parser.add_argument("--reuse", action="store_true",
                        help="keep a build made by the same command and newer than its sources")
    parser.add_argument("--built-only", action="store_true",
                        help="compile nothing: run on builds that --reuse would keep, and fail the others")
    parser.add_argument("--only", default="", help="comma-separated test names from the chosen set")
    parser.add_argument("--tests", default=str(DV_DIR / "tests" / "tests.txt"), help="test list to take the runs from")
    parser.add_argument("--known", default=str(DV_DIR / "known_issues.txt"), help="known issues, whose tests are left out")
    parser.add_argument("--exclusions", default=str(COVERAGE_DIR / "exclusions.txt"))
    parser.add_argument("--merge-only", action="store_true",
                        help="build and run nothing, and summarize the runs that earlier calls left in the work folder")
    args = parser.parse_args()

    listed = {t["name"]: t for t in run_tests.read_tests(Path(args.tests))}
    known, _ = run_tests.read_known(Path(args.known))
    excluded = read_exclusions(Path(args.exclusions))
    unit_runs = [t["name"] for t in listed.values() if t["build"].startswith("unit:") and t["name"].startswith("unit.")]
    top_runs = [t["name"] for t in listed.values() if t["build"] == TOP_LEVEL_BUILD]
    for number, raw in enumerate(LAYOUT_TESTS.read_text().splitlines(), 1):
        name = raw.split("#", 1)[0].strip()
        if not name:
            continue
        if listed.get(name, {}).get("build") != "mp":
            sys.exit(f"coverage: {LAYOUT_TESTS.name}:{number}: {name} is not an MP test of the test list")
        listed[name] = dict(listed[name], build=TOP_LEVEL_BUILD)
        top_runs.append(name)
    names = args.only.split(",") if args.only else [n for n in unit_runs + top_runs if n not in known and not left_out(n)]
    missing = [n for n in names if n not in listed]
    if missing:
        sys.exit(f"coverage: not in the test list: {', '.join(missing)}")
    tests = [listed[n] for n in names]
    work = Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()

    # BUILDS AND RUNS
    # Each build's runs start as soon as it is done, so the unit benches run while the larger
    # builds compile. The builds with the most runs, which take longest, start first.
    builds = {}
    for test in tests:
        builds.setdefault(build_key(test), []).append(test)
    order = sorted(builds, key=lambda key: (key != TOP_LEVEL_BUILD, -len(builds[key])))
    outcomes = {}
    cpu = {"build": 0.0, "run": 0.0}
    largest = 0.0
    if args.merge_only:
        for test in tests:
            _, outcomes[test["name"]], seconds = earlier(test, work)
            cpu["run"] += seconds
        order = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.builds) as build_pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as run_pool:
        pending = {build_pool.submit(build, key, builds[key][0], work, args.build_jobs, args.reuse, args.built_only): "build"
                   for key in order}
        while pending:
            done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                result = future.result()
                if pending.pop(future) == "build":
                    key, ok, seconds, size = result
                    cpu["build"] += seconds
                    largest = max(largest, size)
                    print(f"coverage: build {key} {'done' if ok else 'FAILED'}, {seconds:.0f} s of CPU time, "
                          f"{size:.0f} MB", flush=True)
                    for test in builds[key]:
                        if ok:
                            pending[run_pool.submit(run, test, work, args.timeout)] = "run"
                        else:
                            outcomes[test["name"]] = "not built"
                else:
                    test, outcome, seconds = result
                    cpu["run"] += seconds
                    print(f"coverage: run {test['name']} {outcome}, {seconds:.0f} s of CPU time", flush=True)
                    outcomes[test["name"]] = outcome

    # MERGE AND SUMMARY
    # Every run together, and the top-level runs alone, which exercise the design through its
    # ports only.
    data = sorted(str(p) for p in (work / "run").glob("*/coverage.dat") if outcomes.get(p.parent.name, "not run") != "not run")
    top_level = {t["name"] for t in tests if t["build"] in run_tests.BUILDS}
    top_data = [d for d in data if Path(d).parent.name in top_level]
    merged = merge(data, work / "coverage.info")
    top_merged = merge(top_data, work / "top_level.info")
    units = sorted(p.name for p in (REPO_DIR / "rtl").iterdir() if p.is_dir() and p.name != "include")

    out = ["Line and branch coverage of the RTL in Verilator (make coverage), over these runs:", ""]
    for name in names:
        out.append(f"  {name:16} {outcomes.get(name, 'not run')}")
    if not args.only:
        out += ["", "Left out:"] + [f"  {name:16} {LEFT_OUT[left_out(name)]}" for name in unit_runs if left_out(name)]
        out += [f"  {name:16} in the known-issues list" for name in unit_runs + top_runs if name in known]
    shares = []
    if merged:
        totals, dropped = summarize(data, excluded, work / "missed.txt")
        lines, line_share, branch_share = table("Every run", totals, units)
        out += lines
        shares += [line_share, branch_share]
        out += ["", f"Excluded: {dropped} points in {len(excluded)} constant functions of {args.exclusions}."]
    else:
        out += ["", "No coverage data could be merged."]
    if top_merged:
        lines, _, _ = table("Top-level runs alone", summarize(top_data, excluded)[0], units)
        out += lines
    elif top_level:
        out += ["", "The top-level runs left no coverage data that could be merged."]

    # COVER POINTS
    cover_short = True
    if top_merged:
        declared = cover_bins()
        cover_excluded = read_cover_exclusions(COVER_EXCLUSIONS)
        unknown = [name for name in cover_excluded if name not in declared]
        if unknown:
            sys.exit(f"coverage: {COVER_EXCLUSIONS.name} names bins that are not declared: {', '.join(unknown)}")
        hits = summarize_cover(top_data)
        counted = [name for name in declared if name not in cover_excluded]
        missed = [name for name in counted if hits.get(name, 0) == 0]
        absent = [name for name in declared if name not in hits]
        out += ["", f"Cover points of the test plan (top-level runs): {len(counted) - len(missed)} of {len(counted)} bins hit, "
                    f"{len(cover_excluded)} excluded"]
        out += [f"  missed   {name}" for name in missed]
        out += [f"  excluded {name}: {reason}" for name, reason in cover_excluded.items()]
        out += [f"  not in the data: {name}" for name in absent]
        out += ["", "Points of the test plan with no bin yet:"] + [f"  {group:16} {points}" for group, points in NOT_COUNTED.items()]
        cover_short = bool(missed or absent or NOT_COUNTED)
    out += ["", f"Target: {TARGET:.0f}% of lines and of branches over every run, and every cover point of the test plan hit."]
    (work / "summary.txt").write_text("\n".join(out) + "\n")
    print("\n".join(out))

    # RUN TIME
    print(f"coverage: {time.monotonic() - start:.0f} s of wall time, {cpu['build']:.0f} s of CPU time in builds and "
          f"{cpu['run']:.0f} s in runs, largest build {largest:.0f} MB, {args.builds} builds and {args.jobs} runs at once")

    failed = [n for n in names if outcomes.get(n) != "passed"]
    short = merged and min(shares) < TARGET
    if failed:
        print(f"coverage: {len(failed)} runs did not pass: {', '.join(failed)}")
    if short:
        print(f"coverage: below the target of {TARGET:.0f}%")
    if top_level and cover_short:
        print("coverage: cover points of the test plan missed or not counted")
    return 1 if failed or not merged or short or (top_level and not top_merged) or (top_level and cover_short) else 0


if __name__ == "__main__":
    sys.exit(main())
