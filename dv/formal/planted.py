#!/usr/bin/env python3

import argparse
import csv
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("planted.tsv")


def rows():
    with TABLE.open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def run(row, keep):
    work = Path(tempfile.mkdtemp(prefix=f"bl2_planted_{row['id']}_"))
    shutil.copytree(ROOT / "rtl", work / "rtl")
    shutil.copytree(ROOT / "dv" / "formal", work / "dv" / "formal")

    old = row["old"].replace("\\n", "\n")
    new = row["new"].replace("\\n", "\n")
    target = work / row["file"]
    text = target.read_text()
    if text.count(old) != 1:
        return "old text not found exactly once", work
    target.write_text(text.replace(old, new))

    # Only the row's own property stays, so that the run shows that this property fails.
    script = work / "dv" / "formal" / "bl2_formal.sby"
    lines = script.read_text().replace("\nasync2sync\n",
                                       f"\nchformal -assert -remove c:* c:*{row['property']} %d\nasync2sync\n")
    script.write_text(lines)
    result = subprocess.run(["sby", "-f", "-d", str(work / "run"), "bl2_formal.sby", row["task"]],
                            cwd=work / "dv" / "formal", capture_output=True, text=True)
    status = (work / "run" / "status")
    summary = status.read_text().split()[0] if status.exists() else f"no status, exit {result.returncode}"
    if not keep:
        shutil.rmtree(work)
    return summary, work


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", help="comma-separated ids")
    parser.add_argument("--keep", action="store_true", help="keep each copy and its proof folder")
    args = parser.parse_args()

    wanted = set(args.only.split(",")) if args.only else None
    missed = 0
    for row in rows():
        if wanted and row["id"] not in wanted:
            continue
        summary, work = run(row, args.keep)
        caught = summary == "FAIL"
        missed += not caught
        where = f" ({work})" if args.keep else ""
        print(f"{row['id']}\t{row['task']}\t{row['property']}\t{summary}\t{'caught' if caught else 'MISSED'}{where}",
              flush=True)
    sys.exit(1 if missed else 0)


if __name__ == "__main__":
    main()
