#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import tempfile
import threading
import time
from pathlib import Path

DV_DIR = Path(__file__).resolve().parent
REPO_DIR = DV_DIR.parent

BUILDS = {
    "mp": {"top": "tb_top", "dut": "bl2_mp_top", "rtl": "rtl/bl2_mp.f", "defines": []},
    "up": {"top": "tb_top", "dut": "bl2_up_top", "rtl": "rtl/bl2_up.f", "defines": ["BL2_TB_UP"]},
    "mp_full": {"top": "tb_top", "dut": "bl2_mp_top", "rtl": "rtl/bl2_mp.f", "defines": ["BL2_TB_FULL"]},
    "mp_small": {"top": "tb_top", "dut": "bl2_mp_top", "rtl": "rtl/bl2_mp.f", "defines": ["BL2_TB_SMALL_POOLS"]},
    "layout": {"top": "tb_top", "dut": "bl2_mp_top", "rtl": "rtl/bl2_mp.f", "defines": ["BL2_TB_LAYOUT"]},
    "netlist": {"top": "tb_top", "dut": "bl2_mp_top", "rtl": None, "netlist": True,
                "defines": ["BL2_TB_LAYOUT", "BL2_TB_NETLIST"]},
    "selftest": {"top": "tb_bfm_selftest", "dut": None, "rtl": None, "defines": []},
    "sys2": {"top": "tb_sys", "dut": "bl2_mp_top", "rtl": "rtl/bl2_mp.f", "defines": [], "tb": "sys.f"},
    "sys2small": {"top": "tb_sys", "dut": "bl2_mp_top", "rtl": "rtl/bl2_mp.f", "defines": ["BL2_SYS_SMALL"],
                  "tb": "sys.f"},
    "sys4": {"top": "tb_sys", "dut": "bl2_mp_top", "rtl": "rtl/bl2_mp.f", "defines": ["BL2_SYS4"], "tb": "sys.f"},
    "sys4c16": {"top": "tb_sys", "dut": "bl2_mp_top", "rtl": "rtl/bl2_mp.f", "defines": ["BL2_SYS4", "BL2_SYS_CORES16"],
                "tb": "sys.f"},
}

# Concurrent assertions of the units, bound into the design for every top-level run. The file
# lists are read with paths relative to themselves.
CHECKERS = "rtl/bl2_chk.f"

FIGURE = re.compile(r"^figure (\S+): measured (-?\d+) (\S+), target (\d+)")


def known_build(build):
    """A top-level build, unit:LIST:TOP for a unit testbench, or script:PATH for a checker."""
    if build in BUILDS:
        return True
    parts = build.split(":")
    return (parts[0] == "unit" and len(parts) == 3) or (parts[0] == "script" and len(parts) == 2)


def read_tests(path):
    tests = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) < 3 or not known_build(fields[1]) or not fields[2].isdigit():
            sys.exit(f"{path}:{number}: expected 'name build seed [options]', got '{raw}'")
        options = fields[3:]
        tests.append({
            "name": fields[0],
            "build": fields[1],
            "seed": int(fields[2]),
            "randinit": "randinit" in options,
            "plusargs": [o for o in options if o.startswith("+")],
        })
        unknown = [o for o in options if o != "randinit" and not o.startswith("+")]
        if unknown:
            sys.exit(f"{path}:{number}: unknown options {unknown}")
    names = [t["name"] for t in tests]
    duplicates = sorted({n for n in names if names.count(n) > 1})
    if duplicates:
        sys.exit(f"{path}: duplicate test names {duplicates}")
    return tests


# Known-issue entries that are not tests: a feature not yet built, a target not yet met or a
# weakness found by a probe or by reasoning.
OPEN_KINDS = ("feature:", "target:", "weakness:")


def read_known(path):
    known = {}
    open_items = {}
    if not path.exists():
        return known, open_items
    for raw in path.read_text().splitlines():
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        if not reason.strip():
            sys.exit(f"{path}: entry '{name}' has no reason")
        if name.startswith(OPEN_KINDS):
            open_items[name] = reason.strip()
        else:
            known[name] = reason.strip()
    return known, open_items


def read_order(path, listed):
    """Names of the tests that start first, longest first. Every name must be in some test list."""
    if not path.exists():
        return []
    order = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        name = raw.split("#", 1)[0].strip()
        if not name:
            continue
        if name not in listed:
            sys.exit(f"{path}:{number}: '{name}' is in no test list")
        order.append(name)
    return order


def sim_words(name):
    value = os.environ.get(name, "").strip()
    if not value:
        raise RuntimeError(f"{name} is not set; run through make so that the simulator command is defined")
    return value


def cache_words(work_dir):
    """The option that keeps compiled builds for reuse, or nothing where the simulator has none."""
    option = os.environ.get("SIM_CACHE_OPT", "").strip()
    return shlex.split(option) + [str(work_dir / "cache")] if option else []


# Processors for each simulation's own build threads, set from the job count in main().
BUILD_THREADS = 1


def build_thread_words():
    option = os.environ.get("SIM_BUILD_THREADS_OPT", "").strip()
    return shlex.split(option) + [str(BUILD_THREADS)] if option else []


def command(test, work_dir):
    """Build the simulator command from the words that the make include exports."""
    kind = test["build"].split(":")
    if kind[0] == "script":
        script = REPO_DIR / kind[1]
        if not script.exists():
            raise FileNotFoundError(f"script {kind[1]} is missing")
        return [sys.executable, str(script)]
    if kind[0] == "unit":
        unit_list = REPO_DIR / kind[1]
        if not unit_list.exists():
            raise FileNotFoundError(f"file list {kind[1]} is missing")
        return (shlex.split(sim_words("SIM")) +
                [sim_words("SIM_LIST_OPT"), str(unit_list), sim_words("SIM_TOP_OPT"), kind[2],
                 sim_words("SIM_SEED_OPT"), str(test["seed"])] + cache_words(work_dir) + build_thread_words() +
                test["plusargs"])
    build = BUILDS[test["build"]]
    argv = shlex.split(sim_words("SIM"))
    argv += [sim_words("SIM_TOP_OPT"), build["top"], sim_words("SIM_SEED_OPT"), str(test["seed"])]
    define = sim_words("SIM_DEFINE_OPT")
    argv += [define + name for name in build["defines"]]
    argv += cache_words(work_dir) + build_thread_words()
    lists = []
    if build.get("netlist"):
        # The synthesized netlist with its cell and macro models stands in for the RTL, and the
        # RTL's bound checkers are left out, since they name signals that the netlist does not keep.
        files = shlex.split(sim_words("NETLIST_FILES"))
        missing = [f for f in files if not Path(f).exists()]
        if missing:
            raise FileNotFoundError(f"netlist or model files missing: {' '.join(missing)}")
        argv += shlex.split(os.environ.get("SIM_NETLIST_OPT", "")) + files
        lists += [DV_DIR / "tb" / "tb.f"]
    elif build["rtl"]:
        lists += [REPO_DIR / build["rtl"], REPO_DIR / CHECKERS, DV_DIR / "tb" / build.get("tb", "tb.f")]
    else:
        lists += [DV_DIR / "tb" / "selftest.f"]
    for path in lists:
        if not path.exists():
            raise FileNotFoundError(f"file list {path.relative_to(REPO_DIR)} is missing")
        argv += [sim_words("SIM_LIST_OPT"), str(path)]
    if test["randinit"]:
        template = sim_words("SIM_RANDINIT")
        argv += shlex.split(template.format(seed=test["seed"], dut=build["dut"]))
    plusargs = [f"+seed={test['seed']}"] + test["plusargs"]
    if not any(p.startswith("+TEST=") for p in plusargs):
        plusargs.insert(0, f"+TEST={test['name'].split('.')[0]}")
    return argv + plusargs


def simulate(argv, timeout):
    """Run one simulation to its end or to the time limit, and return its output, its exit status,
    the CPU time of it and of every process it waited for, and whether the time limit stopped it."""
    stopped = []

    def stop():
        stopped.append(True)
        process.kill()

    with tempfile.TemporaryFile() as out:
        process = subprocess.Popen(argv, cwd=REPO_DIR, stdout=out, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL)
        timer = threading.Timer(timeout, stop)
        timer.start()
        try:
            _, status, usage = os.wait4(process.pid, 0)
        finally:
            timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
        out.seek(0)
        output = out.read().decode(errors="replace")
    return output, process.returncode, usage.ru_utime + usage.ru_stime, bool(stopped)


def run_one(test, work_dir, timeout):
    started = time.time()
    result = {"test": test, "status": "FAIL", "reason": "", "figures": [], "seconds": 0.0, "cpu": 0.0}
    log = work_dir / f"{test['name']}.log"
    try:
        argv = command(test, work_dir)
    except (RuntimeError, FileNotFoundError, KeyError, IndexError) as error:
        result["reason"] = str(error)
        return result
    try:
        output, exit_code, result["cpu"], timed_out = simulate(argv, timeout)
    except OSError as error:
        result["reason"] = f"simulator could not start: {error}"
        return result
    if timed_out:
        log.write_text(output)
        result["reason"] = f"wall-clock time-out after {timeout} s"
        result["seconds"] = time.time() - started
        return result
    log.write_text(output)
    result["seconds"] = time.time() - started
    lines = output.splitlines()
    for line in lines:
        match = FIGURE.match(line.strip())
        if match:
            result["figures"].append(match.groups())
    kind = test["build"].split(":")
    if kind[0] == "unit":
        # unit testbenches close with "<top>: PASS" and report failures with FAIL or ERROR
        passed = any(l.strip().startswith(f"{kind[2]}: PASS") for l in lines)
        failed = any("FAIL" in l or "ERROR" in l for l in lines)
    elif kind[0] == "script":
        passed = True
        failed = False
    else:
        passed = any(l.strip() == "TEST PASSED" for l in lines)
        failed = any(l.strip().startswith("TEST FAILED") for l in lines)
    if exit_code != 0:
        result["reason"] = f"exit status {exit_code}"
    elif passed and failed:
        result["reason"] = "both a pass and a failure reported"
    elif failed:
        result["reason"] = "failure reported"
    elif not passed:
        result["reason"] = "no pass line"
    else:
        result["status"] = "PASS"
    if result["status"] == "FAIL":
        first_error = next((l for l in lines if "error" in l.lower()), "")
        if first_error:
            result["reason"] += f": {first_error.strip()[:160]}"
    return result


def main():
    parser = argparse.ArgumentParser(description="Run the test list and report each test as passed, failed or known.")
    parser.add_argument("--tests", default=str(DV_DIR / "tests" / "tests.txt"))
    parser.add_argument("--known", default=str(DV_DIR / "known_issues.txt"))
    parser.add_argument("--work", default=os.environ.get("DV_WORK", str(REPO_DIR / "build" / "dv")))
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("DV_TIMEOUT", "900")))
    parser.add_argument("--only", default="", help="comma-separated test names")
    parser.add_argument("--order", default=str(DV_DIR / "tests" / "order.txt"),
                        help="tests that start first, longest first")
    parser.add_argument("--build-threads", type=int, default=0,
                        help="build threads of each simulation (default the processors divided by --jobs)")
    parser.add_argument("--results", default="",
                        help="table of each test's status, wall and CPU time (default results.tsv in the work folder)")
    args = parser.parse_args()

    # BUILD THREADS
    # Each simulation gets its share of the processors for its background builds, so that a run
    # of one job per processor does not start one build thread per processor in every job.
    global BUILD_THREADS
    BUILD_THREADS = args.build_threads or max(1, len(os.sched_getaffinity(0)) // max(1, args.jobs))

    tests = read_tests(Path(args.tests))
    known, open_items = read_known(Path(args.known))
    listed = {t["name"] for t in tests}
    for other in sorted((DV_DIR / "tests").glob("tests*.txt")):
        listed |= {t["name"] for t in read_tests(other)}
    if args.only:
        wanted = set(args.only.split(","))
        missing = wanted - {t["name"] for t in tests}
        if missing:
            sys.exit(f"no such tests: {sorted(missing)}")
        tests = [t for t in tests if t["name"] in wanted]
    work_dir = Path(args.work).resolve()
    work_dir.mkdir(parents=True, exist_ok=True)

    # START ORDER
    # The slowest tests start first so that they do not finish alone at the end of the run. The
    # rest keep the order of the list.
    order = read_order(Path(args.order), listed)
    rank = {name: index for index, name in enumerate(order)}
    tests.sort(key=lambda t: rank.get(t["name"], len(order)))

    # RESULTS TABLE
    # One row per test as it ends, so that a run stopped part way still leaves its times.
    results_path = Path(args.results) if args.results else work_dir / "results.tsv"
    results_file = results_path.open("w")
    results_file.write("test\tbuild\tseed\tstatus\twall_s\tcpu_s\n")

    started = time.time()
    cpu_before = os.times()
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, t, work_dir, args.timeout) for t in tests]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            test = result["test"]
            tag = result["status"]
            if tag == "FAIL" and test["name"] in known:
                tag = "KNOWN"
            result["tag"] = tag
            detail = f" ({result['reason']})" if result["reason"] else ""
            print(f"{tag:5} {test['name']} [{test['build']}, seed {test['seed']}] "
                  f"{result['seconds']:.1f} s, {result['cpu']:.1f} s CPU{detail}", flush=True)
            results.append(result)
            results_file.write(f"{test['name']}\t{test['build']}\t{test['seed']}\t{tag}\t"
                               f"{result['seconds']:.1f}\t{result['cpu']:.1f}\n")
            results_file.flush()

    results_file.close()
    cpu_after = os.times()
    wall = time.time() - started
    cpu = (cpu_after.children_user - cpu_before.children_user) + (cpu_after.children_system - cpu_before.children_system)

    figures = [(r["test"]["name"], f) for r in results for f in r["figures"]]
    if figures:
        print("\nmeasured figures")
        for name, (figure, measured, unit, target) in sorted(figures):
            print(f"  {figure:22} measured {measured:>6} {unit:7} target {target:>4}  ({name})")

    # A known issue must name a test of some list; one of this list must have run.
    this_list = {t["name"] for t in read_tests(Path(args.tests))}
    ran = {r["test"]["name"] for r in results}
    not_run = sorted(n for n in known if n in this_list and n not in ran and not args.only)
    not_run += sorted(n for n in known if n not in listed)
    known_passing = sorted(r["test"]["name"] for r in results if r["tag"] == "PASS" and r["test"]["name"] in known)
    for name in known_passing:
        print(f"note: {name} is listed as a known issue but passed")
    for name in not_run:
        print(f"error: {name} is listed as a known issue but did not run or is in no test list")

    passed = sum(1 for r in results if r["tag"] == "PASS")
    failed = sum(1 for r in results if r["tag"] == "FAIL")
    known_failed = [r for r in results if r["tag"] == "KNOWN"]
    print(f"\nknown failures: {len(known_failed)}")
    for r in known_failed:
        print(f"  {r['test']['name']}: {known[r['test']['name']]}")
    if open_items:
        print(f"\nopen items: {len(open_items)}")
        for name, reason in open_items.items():
            print(f"  {name}: {reason}")
    print(f"{len(results)} tests in {wall:.0f} s of wall time and {cpu:.0f} s of CPU time, {args.jobs} at a time")
    print(f"times of each test in {results_path}")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed or not_run or not results else 0)


if __name__ == "__main__":
    main()
