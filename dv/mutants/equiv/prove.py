#!/usr/bin/env python3
"""Prove a row of the mutant table equivalent to the unmutated module with Yosys."""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

EQUIV_DIR = Path(__file__).resolve().parent
REPO_DIR = EQUIV_DIR.parents[2]
sys.path.insert(0, str(EQUIV_DIR.parent))
import run  # noqa: E402  (the table reader and fault applier of the mutant runner)

# Unit, top module and the other RTL files it instantiates, for every row proved here
UNITS = {
    "4": ("bl2_home_pwb", ["rtl/common/bl2_fifo.v", "rtl/common/bl2_rr_arb.v"]),
    "20": ("bl2_cif_xi", ["rtl/common/bl2_rr_arb.v"]),
}

SCRIPT = """\
read_verilog -DSYNTHESIS -I{include} {gold_files}
hierarchy -top {top}
proc
flatten
memory -nomap
memory_map
async2sync
opt_clean
rename {top} gold
design -stash gold
read_verilog -DSYNTHESIS -I{include} {gate_files}
hierarchy -top {top}
proc
flatten
memory -nomap
memory_map
async2sync
opt_clean
rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -undef
equiv_induct -undef
equiv_status -assert
"""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--id", required=True, help="mutant id")
    parser.add_argument("--work", default=str(REPO_DIR / "build" / "mutants" / "equiv"))
    args = parser.parse_args()

    rows = {r["id"]: r for r in run.read_table()}
    if args.id not in rows or args.id not in UNITS:
        sys.exit(f"prove: no equivalence set-up for mutant {args.id}")
    row = rows[args.id]
    top, others = UNITS[args.id]

    # Mutated copy of the one faulty file
    work = Path(args.work) / f"m{int(args.id):03d}"
    if work.exists():
        shutil.rmtree(work)
    (work / Path(row["file"]).parent).mkdir(parents=True)
    shutil.copy2(REPO_DIR / row["file"], work / row["file"])
    if not run.apply(row, work):
        sys.exit(f"prove: mutant {args.id} no longer applies")
    if (work / row["file"]).read_text() == (REPO_DIR / row["file"]).read_text():
        sys.exit(f"prove: mutant {args.id} left its file unchanged")

    gold = [str(REPO_DIR / f) for f in others + [row["file"]]]
    gate = [str(REPO_DIR / f) for f in others] + [str(work / row["file"])]
    script = work / "equiv.ys"
    script.write_text(SCRIPT.format(include=REPO_DIR / "rtl" / "include", top=top,
                                    gold_files=" ".join(gold), gate_files=" ".join(gate)))
    log = work / "equiv.log"
    with open(log, "w") as out:
        done = subprocess.run(["yosys", "-q", "-l", str(log.with_suffix(".full.log")), str(script)],
                              stdout=out, stderr=subprocess.STDOUT)
    text = log.with_suffix(".full.log").read_text(errors="replace") if log.with_suffix(".full.log").exists() else ""
    # Pass only on a clean exit and an explicit report that no cell is left unproven.
    if done.returncode == 0 and "Equivalence successfully proven!" in text:
        print(f"EQUIV {args.id} {row['file']}:{row['line']} proven")
        return 0
    print(f"NOT-PROVEN {args.id} {row['file']}:{row['line']} (see {log.with_suffix('.full.log')})")
    return 1


if __name__ == "__main__":
    sys.exit(main())
