#!/usr/bin/env python3
"""Apply each fault of the mutant table to a copy of the repository and run its test there."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import tempfile
import time
from pathlib import Path

MUTANT_DIR = Path(__file__).resolve().parent
REPO_DIR = MUTANT_DIR.parents[1]
TABLE = MUTANT_DIR / "mutants.tsv"
MAX_WAIVED = 2
COPY_ITEMS = ["rtl", "dv", "include", "Makefile", "tools", "syn"]


def read_table():
    lines = TABLE.read_text().splitlines()
    columns = lines[0].split("\t")
    return [dict(zip(columns, l.split("\t"))) for l in lines[1:] if l and not l.startswith("#")]


def apply(row, copy):
    """Apply the fault at its line, or at the one line that still holds its old text when edits
    above it have moved it."""
    path = copy / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].split("//", 1)[0].strip() != row["old"]:
        matches = [i for i, l in enumerate(lines) if l.split("//", 1)[0].strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return True


def run_child(argv, cwd):
    """Run a command to its end and return its output and the CPU time of it and of every process
    it waited for."""
    with tempfile.TemporaryFile() as out:
        process = subprocess.Popen(argv, cwd=cwd, stdout=out, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
        out.seek(0)
        return process.returncode, out.read().decode(errors="replace"), usage.ru_utime + usage.ru_stime


def prove_one(row, work):
    script = row["test"].split(":", 1)[1]
    argv = [sys.executable, str(MUTANT_DIR / "equiv" / script), "--id", row["id"], "--work", str(work / "equiv")]
    code, output, cpu = run_child(argv, REPO_DIR)
    if code == 0 and re.search(r"^EQUIV\s", output, re.M):
        return row, "proven", "", cpu
    return row, "unproven", output[-400:], cpu


def run_one(row, work, timeout):
    started = time.time()
    row, outcome, detail, cpu = run_row(row, work, timeout)
    return row, outcome, detail, time.time() - started, cpu


def run_row(row, work, timeout):
    # A waived row is reported and not run. A row proved equivalent runs its proof in place of a
    # test.
    if row["test"].startswith("waived:"):
        return row, "waived", "", 0.0
    if row["test"].startswith("equiv:"):
        return prove_one(row, work)
    copy = work / f"m{int(row['id']):03d}"
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for item in COPY_ITEMS:
        source = REPO_DIR / item
        if source.is_dir():
            shutil.copytree(source, copy / item, ignore=shutil.ignore_patterns("build"))
        elif source.exists():
            shutil.copy2(source, copy / item)
    if not apply(row, copy):
        return row, "line gone", "", 0.0
    argv = [sys.executable, "dv/run_tests.py", "--only", row["test"], "--known", os.devnull,
            "--work", str(copy / "build" / "dv"), "--jobs", "1", "--timeout", str(timeout),
            "--build-threads", str(BUILD_THREADS)]
    _, output, cpu = run_child(argv, copy)
    log_path = copy / "build" / "dv" / f"{row['test']}.log"
    log = log_path.read_text(errors="replace") if log_path.exists() else output
    # A fault that does not compile, or a run stopped by the wall clock, is not a kill.
    if re.search(r"^\S+:\d+: error:", log, re.M):
        return row, "no build", "", cpu
    if "wall-clock time-out" in output:
        return row, "time-out", "", cpu
    if re.search(r"^FAIL\s", output, re.M):
        return row, "killed", "", cpu
    if re.search(r"^PASS\s", output, re.M):
        return row, "survived", "", cpu
    return row, "unparsed", output[-400:], cpu


# Each row's simulation compiles with its share of the processors, set from the job count.
BUILD_THREADS = 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", default=str(REPO_DIR / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--only", default="", help="comma-separated mutant ids")
    parser.add_argument("--units", default="", help="comma-separated units, every row of each")
    args = parser.parse_args()
    global BUILD_THREADS
    BUILD_THREADS = max(1, len(os.sched_getaffinity(0)) // max(1, args.jobs))

    # Without the make include no simulator is defined, and every test would fail and count as
    # a kill, so the runner refuses to start.
    if not os.environ.get("SIM", "").strip():
        sys.exit("mutants: SIM is not set; run through make mutants")

    rows = read_table()
    waived = [r["id"] for r in rows if r["test"].startswith("waived:")]
    if len(waived) > MAX_WAIVED:
        sys.exit(f"mutants: rows {', '.join(waived)} are waived, at most {MAX_WAIVED} may be")
    if args.units:
        wanted = set(args.units.split(","))
        unknown = wanted - {r["unit"] for r in rows}
        if unknown:
            sys.exit(f"mutants: no rows of unit {', '.join(sorted(unknown))}")
        rows = [r for r in rows if r["unit"] in wanted]
    if args.only:
        wanted = set(args.only.split(","))
        rows = [r for r in rows if r["id"] in wanted]
    if not rows:
        sys.exit("mutants: the table has no rows to run")
    work = Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    results = []
    started = time.time()
    total_cpu = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, detail, seconds, cpu in pool.map(lambda r: run_one(r, work, args.timeout), rows):
            print(f"{row['id']:>3} {outcome:9} {row['test']:14} {row['file']}:{row['line']} "
                  f"{row['operator']} {seconds:.0f} s, {cpu:.0f} s CPU", flush=True)
            total_cpu += cpu
            if detail:
                print(detail)
            results.append((row, outcome))
    counts = {}
    for _, outcome in results:
        counts[outcome] = counts.get(outcome, 0) + 1
    print("mutants: " + ", ".join(f"{n} {k}" for k, n in sorted(counts.items())))
    print(f"mutants: {len(results)} rows in {time.time() - started:.0f} s of wall time and {total_cpu:.0f} s of "
          f"CPU time, {args.jobs} at a time")
    # Every row must be killed, proved equivalent or waived; a survivor, a time-out, an unparsed result, an
    # undecided proof or a row that no longer applies fails the run until the table or the tests
    # are mended.
    settled = counts.get("killed", 0) + counts.get("proven", 0) + counts.get("waived", 0)
    return 0 if settled == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
