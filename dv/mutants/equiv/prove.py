#!/usr/bin/env python3
"""Prove a row of the mutant table equivalent to the unmutated module with Yosys."""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

EQUIV_DIR = Path(__file__).resolve().parent
REPO_DIR = EQUIV_DIR.parents[2]
sys.path.insert(0, str(EQUIV_DIR.parent))
import run  # noqa: E402  (the table reader and fault applier of the mutant runner)

# Top module, the other RTL files it instantiates and, for a proof of one output alone, that output
UNITS = {
    "4": ("bl2_home_pwb", ["rtl/common/bl2_fifo.v", "rtl/common/bl2_rr_arb.v"], "m_axi_awid"),
    "20": ("bl2_cif_xi", ["rtl/common/bl2_rr_arb.v", "rtl/common/bl2_wait_batch.v"], ""),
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

# One copy of the unit drives the output from the old text and a kept wire from the new text.
# Without -seq the registers and the memory macros' outputs are free, so the two are proved equal
# for every state and every input.
OUTPUT_SCRIPT = """\
read_verilog -DSYNTHESIS -I{include} {files}
hierarchy -top {top}
proc
flatten
memory -nomap
memory_map
async2sync
dffunmap
sat -verify -prove {output} {twin} -ignore_unknown_cells
"""


def output_only(text, row, output):
    """The range of the output's declaration, when the row's line is a continuous assignment of
    the output and every other use of its name is its port list entry or its declaration."""
    name = re.compile(rf"\b{re.escape(output)}\b")
    declaration = re.compile(rf"^output\s+(?:wire\s+)?(\[[^]]*\])?\s*{re.escape(output)};$")
    assigned = False
    width = None
    for line in text.splitlines():
        code = line.split("//", 1)[0].strip()
        if not name.search(code):
            continue
        match = declaration.match(code)
        if match:
            width = match.group(1) or ""
        elif code == row["old"] and re.match(rf"^assign\s+{re.escape(output)}\s*=", code):
            assigned = True
        elif code not in (output, output + ","):
            return None
    return width if assigned else None


def prove_output(row, top, others, output, work):
    """Write the unit with both texts of the line side by side and return the proof script."""
    text = (REPO_DIR / row["file"]).read_text()
    width = output_only(text, row, output)
    if width is None:
        sys.exit(f"prove: {output} is read inside {row['file']} or not assigned by the row's line")
    twin = f"{output}_mutant"
    lines = text.splitlines(keepends=True)
    index = next(i for i, l in enumerate(lines) if l.split("//", 1)[0].strip() == row["old"])
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    new = re.sub(rf"^assign\s+{re.escape(output)}\b", f"assign {twin}", row["new"])
    lines[index] += f"{indent}(* keep *) wire {width} {twin};\n{indent}{new}\n"
    pair = work / "pair" / row["file"]
    pair.parent.mkdir(parents=True)
    pair.write_text("".join(lines))
    files = [str(REPO_DIR / f) for f in others] + [str(pair)]
    return OUTPUT_SCRIPT.format(include=REPO_DIR / "rtl" / "include", top=top, files=" ".join(files),
                                output=output, twin=twin)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--id", required=True, help="mutant id")
    parser.add_argument("--work", default=str(REPO_DIR / "build" / "mutants" / "equiv"))
    args = parser.parse_args()

    rows = {r["id"]: r for r in run.read_table()}
    if args.id not in rows or args.id not in UNITS:
        sys.exit(f"prove: no equivalence set-up for mutant {args.id}")
    row = rows[args.id]
    top, others, output = UNITS[args.id]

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

    # A line that drives one output read nowhere else in the unit changes that output alone, so
    # the proof of that output stands for the unit. Any other line is proved over the whole unit.
    script = work / "equiv.ys"
    if output:
        script.write_text(prove_output(row, top, others, output, work))
        success = "SAT proof finished - no model found: SUCCESS!"
    else:
        gold = [str(REPO_DIR / f) for f in others + [row["file"]]]
        gate = [str(REPO_DIR / f) for f in others] + [str(work / row["file"])]
        script.write_text(SCRIPT.format(include=REPO_DIR / "rtl" / "include", top=top,
                                        gold_files=" ".join(gold), gate_files=" ".join(gate)))
        success = "Equivalence successfully proven!"
    log = work / "equiv.log"
    with open(log, "w") as out:
        done = subprocess.run(["yosys", "-q", "-l", str(log.with_suffix(".full.log")), str(script)],
                              stdout=out, stderr=subprocess.STDOUT)
    text = log.with_suffix(".full.log").read_text(errors="replace") if log.with_suffix(".full.log").exists() else ""
    # Pass only on a clean exit and the solver's own report of success.
    if done.returncode == 0 and success in text:
        print(f"EQUIV {args.id} {row['file']}:{row['line']} proven")
        return 0
    print(f"NOT-PROVEN {args.id} {row['file']}:{row['line']} (see {log.with_suffix('.full.log')})")
    return 1


if __name__ == "__main__":
    sys.exit(main())
