#!/usr/bin/env python3

import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
VH_PATH = ROOT / "rtl" / "include" / "bl2_regs.vh"
H_PATH = ROOT / "include" / "bl2_regs.h"
GUARD = "BL2_REGS_H"

VH_LINE = re.compile(
    r"^\s*localparam\s+(?:\[\s*\d+\s*:\s*0\s*\]\s*|integer\s+)?(\w+)\s*=\s*([^;]+);\s*(?://.*)?$")
H_LINE = re.compile(r"^\s*#define\s+(\w+)(?:\s+(\S+))?\s*(?:/\*.*\*/)?\s*$")


def verilog_value(text):
    text = text.strip().replace("_", "")
    sized = re.fullmatch(r"(\d+)?'([hdbo])([0-9a-fA-F]+)", text)
    if sized:
        base = {"h": 16, "d": 10, "b": 2, "o": 8}[sized.group(2)]
        return int(sized.group(3), base)
    if re.fullmatch(r"\d+", text):
        return int(text)
    raise ValueError(text)


def c_value(text):
    text = text.strip()
    match = re.fullmatch(r"(0[xX][0-9a-fA-F]+|\d+)[uU]?[lL]{0,2}", text)
    if not match:
        raise ValueError(text)
    return int(match.group(1), 0)


def read_vh(errors):
    values = {}
    for number, line in enumerate(VH_PATH.read_text().splitlines(), 1):
        if "localparam" not in line:
            continue
        match = VH_LINE.match(line)
        if not match:
            errors.append(f"{VH_PATH.name}:{number}: cannot parse: {line.strip()}")
            continue
        try:
            values[match.group(1)] = verilog_value(match.group(2))
        except ValueError:
            errors.append(f"{VH_PATH.name}:{number}: cannot parse value: {match.group(2)}")
    return values


def read_h(errors):
    values = {}
    for number, line in enumerate(H_PATH.read_text().splitlines(), 1):
        if "#define" not in line:
            continue
        match = H_LINE.match(line)
        if not match:
            errors.append(f"{H_PATH.name}:{number}: cannot parse: {line.strip()}")
            continue
        name, value = match.groups()
        if name == GUARD and value is None:
            continue
        if value is None:
            errors.append(f"{H_PATH.name}:{number}: {name} has no value")
            continue
        try:
            values[name] = c_value(value)
        except ValueError:
            errors.append(f"{H_PATH.name}:{number}: cannot parse value: {value}")
    return values


def main():
    errors = []
    for path in (VH_PATH, H_PATH):
        if not path.is_file():
            print(f"check_regs: missing {path}")
            return 1
    vh_values = read_vh(errors)
    h_values = read_h(errors)
    if not vh_values:
        errors.append(f"{VH_PATH.name}: no localparam found")
    for name in sorted(vh_values.keys() - h_values.keys()):
        errors.append(f"{name} is in {VH_PATH.name} but not in {H_PATH.name}")
    for name in sorted(h_values.keys() - vh_values.keys()):
        errors.append(f"{name} is in {H_PATH.name} but not in {VH_PATH.name}")
    for name in sorted(vh_values.keys() & h_values.keys()):
        if vh_values[name] != h_values[name]:
            errors.append(f"{name}: {vh_values[name]:#x} in {VH_PATH.name}, "
                          f"{h_values[name]:#x} in {H_PATH.name}")
    for error in errors:
        print(f"check_regs: {error}")
    if errors:
        print(f"check_regs: FAIL, {len(errors)} difference(s)")
        return 1
    print(f"check_regs: PASS, {len(vh_values)} names agree")
    return 0


if __name__ == "__main__":
    sys.exit(main())
