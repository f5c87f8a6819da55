#!/usr/bin/env python3
"""Draw RTL lines with shuf and give each one fault from the fixed operator list."""

import argparse
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

REPO_DIR = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]

# FIXED OPERATOR LIST
# Each entry is a name, a pattern for one occurrence and its replacement. A drawn line takes the
# first operator, in an order shuffled per line, that matches it.
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
    ("bitor-to-bitand", r"(?<![|])\|(?![|])", "&"),
    ("xor-to-xnor", r"\^(?!~)", "~^"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~(?![&|^])", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("lt-to-ge", r"(?<![<])<(?![<=])", ">="),
    ("gt-to-le", r"(?<![-=>])>(?![>=])", "<="),
]

# A line that names one of these words decides control flow, state or a handshake.
CONTROL = re.compile(r"\bif\b|\bcase\b|\?|valid|ready|state|grant|pick|full|empty|done|hold|busy|"
                     r"credit|lock|free|pend|alloc|head|tail|stall|retry|reject|timeout|ack|nak|init|replay|match|"
                     r"hit|miss|over|last|first|enable|_en\b|\bgo\b|_up\b|down|take|sel")

# A register loaded with a constant is usually a reset or a clear, where a fault is often
# equivalent, so such lines are not drawn.
CONSTANT = re.compile(r"(<=|=)\s*(\{[^{}]*\{1'b[01]\}\}|\d*'[bdh][0-9a-fA-F_]+|'0|\d+|\{?[A-Z_0-9]+\}?)\s*;\s*$")

SKIP = re.compile(r"^\s*(//|`|input\b|output\b|inout\b|parameter\b|localparam\b|module\b|endmodule|"
                  r"function\b|endfunction|genvar\b|integer\b|for\s*\(|\.\w+\s*\(|\)\s*;|/\*|\*)")

# Test that runs each unit's RTL most directly.
UNIT_TEST = {
    "cif": "unit.cif", "pipe": "unit.pipe", "dir": "unit.pipe", "data": "unit.pipe",
    "lfc": "unit.lfc", "xi": "unit.xi", "link": "unit.link", "ras": "unit.ras",
    "io": "unit.io_path", "slice": "random.s11", "die": "random.s11",
    "freq": "unit.fabric", "fsnp": "unit.fabric",
}
FILE_TEST = {
    "bl2_fifo.v": "unit.fifo", "bl2_rr_arb.v": "unit.rr_arb", "bl2_secded_enc.v": "unit.secded",
    "bl2_secded_dec.v": "unit.secded", "bl2_crc16.v": "unit.crc16", "bl2_ram_sp.v": "unit.ram",
    "bl2_ram_1r1w.v": "unit.ram", "bl2_rst_sync.v": "smoke", "bl2_home_axi.v": "unit.home_axi",
    "bl2_home_pwb.v": "unit.home_axi", "bl2_home_slice.v": "unit.io_path",
    "bl2_io_front.v": "unit.io_front", "bl2_fab_mux.v": "unit.fab_mux",
    "bl2_lfc_pick.v": "unit.lfc_pick",
}


ASSIGN = re.compile(r"^\s*(?:assign\s+)?[\w.\[\]:+\-\s`']*?\w\]?\s*(<=|=)(?!=)")
CONDITION = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\(")


# Generate branches pick an implementation by parameter, and the reset branch is structure.
GENERATE = re.compile(r"begin\s*:|rst_n")


def mutable_span(code):
    """The part of a line that a fault may touch: an assignment's right side or an if condition,
    with bit and part selects blanked so that widths and indices stay as written."""
    start = None
    condition = CONDITION.match(code)
    if condition:
        start = condition.end()
    else:
        assign = ASSIGN.match(code)
        if assign and not re.match(r"^\s*(wire|reg)\b[^=]*$", code):
            start = assign.end()
    if start is None:
        return None
    masked = list(code)
    depth = 0
    for index, char in enumerate(code):
        if char == "[":
            depth += 1
        if depth or index < start:
            masked[index] = " "
        if char == "]" and depth:
            depth -= 1
    return "".join(masked)


def find(pattern, code):
    span = mutable_span(code)
    return re.search(pattern, span) if span is not None else None


def candidates():
    pools = {"control": [], "data": []}
    for path in sorted((REPO_DIR / "rtl").glob("*/*.v")):
        unit = path.parent.name
        if unit in ("include", "top"):
            continue
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//", 1)[0].rstrip()
            if not code.strip() or SKIP.search(code) or CONSTANT.search(code) or GENERATE.search(code):
                continue
            if not any(find(pattern, code) for _, pattern, _ in OPERATORS):
                continue
            kind = "control" if CONTROL.search(code) else "data"
            pools[kind].append(f"{path.relative_to(REPO_DIR)}:{number}")
    return pools


def shuf(items, count, seed):
    rng = random.Random(seed)
    with tempfile.NamedTemporaryFile() as source:
        source.write(bytes(rng.getrandbits(8) for _ in range(1 << 16)))
        source.flush()
        done = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                              input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return done.stdout.split()


def mutate(code, seed):
    rng = random.Random(seed)
    order = list(OPERATORS)
    rng.shuffle(order)
    for name, pattern, replacement in order:
        match = find(pattern, code)
        if match:
            return name, code[:match.start()] + replacement + code[match.end():]
    return None, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30, help="rows to add, half control and half data")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rows = []
    if TABLE.exists():
        lines = TABLE.read_text().splitlines()
        rows = [dict(zip(COLUMNS, l.split("\t"))) for l in lines[1:] if l and not l.startswith("#")]
    taken = {f"{r['file']}:{r['line']}" for r in rows}

    pools = candidates()
    half = args.count // 2
    drawn = []
    for kind, count in (("control", args.count - half), ("data", half)):
        pool = [c for c in pools[kind] if c not in taken]
        drawn += [(kind, c) for c in shuf(pool, count, args.seed + len(kind))]

    next_id = max([int(r["id"]) for r in rows], default=0) + 1
    for kind, place in drawn:
        file_name, number = place.rsplit(":", 1)
        path = REPO_DIR / file_name
        text = path.read_text().splitlines()[int(number) - 1]
        code = text.split("//", 1)[0].rstrip()
        operator, new_code = mutate(code, args.seed * 1000 + next_id)
        unit = path.parent.name
        rows.append({
            "id": str(next_id), "unit": unit, "file": file_name, "line": number, "kind": kind,
            "operator": operator, "old": code.strip(), "new": new_code.strip(),
            "test": FILE_TEST.get(path.name, UNIT_TEST.get(unit, "random.s11")),
        })
        next_id += 1

    with TABLE.open("w") as out:
        out.write("\t".join(COLUMNS) + "\n")
        out.write("# Deliberate test bugs: each row is one fault applied to a copy of the RTL, never to the product.\n")
        for row in rows:
            out.write("\t".join(row[c] for c in COLUMNS) + "\n")
    print(f"{len(drawn)} rows added, {len(rows)} in the table")


if __name__ == "__main__":
    sys.exit(main())
