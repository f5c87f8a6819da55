#!/usr/bin/env python3

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
NUMBER = r"(-?\d+(?:\.\d+)?)"


class ReportError(Exception):
    pass


def read_sections(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
            sections[name] = []
        elif line.strip():
            if name is None:
                raise ReportError(f"{path}: line before any section: {line!r}")
            sections[name].append(line.strip())
    return sections


def section(sections, name):
    if name not in sections:
        raise ReportError(f"section '{name}' is missing")
    if not sections[name]:
        raise ReportError(f"section '{name}' is empty")
    return sections[name]


# Every line of a section that is read must parse, so a changed report fails here.
def counts(lines, name, labels):
    values = {}
    for line in lines:
        match = re.fullmatch(r"([a-z ]+?) (\d+)", line)
        if not match or match.group(1) not in labels:
            raise ReportError(f"section '{name}': line does not parse: {line!r}")
        values[match.group(1)] = int(match.group(2))
    for label in labels:
        if label not in values:
            raise ReportError(f"section '{name}' has no line '{label} N'")
    return values


def area(lines):
    if len(lines) != 1:
        raise ReportError(f"section 'area' has {len(lines)} lines, not one")
    match = re.fullmatch(rf"Design area {NUMBER} um\^2 {NUMBER}% utilization\.?", lines[0])
    if not match:
        raise ReportError(f"section 'area': line does not parse: {lines[0]!r}")
    return float(match.group(1)), float(match.group(2))


# A slack_only report has a header, a rule and one line per path group.
def slack(lines, name):
    groups = {}
    for line in lines:
        if line.startswith("Group") or set(line) <= {"-"}:
            continue
        match = re.fullmatch(rf"(\S+)\s+{NUMBER}", line)
        if not match:
            raise ReportError(f"section '{name}': line does not parse: {line!r}")
        groups[match.group(1)] = float(match.group(2))
    if not groups:
        raise ReportError(f"section '{name}' has no path group")
    return min(groups.values())


def drc_errors(log_dir):
    path = log_dir / "5_2_route.json"
    try:
        metrics = json.loads(path.read_text())
    except (OSError, ValueError) as error:
        raise ReportError(f"cannot read {path}: {error}")
    key = "detailedroute__route__drc_errors"
    if not isinstance(metrics.get(key), int):
        raise ReportError(f"{key} missing or not a count in {path}")
    return metrics[key]


def main():
    if len(sys.argv) != 2:
        print("usage: check_metrics.py PNR_DIR", file=sys.stderr)
        return 2
    work = Path(sys.argv[1])
    reports = work / "reports/asap7/bl2_pnr/base"
    logs = work / "logs/asap7/bl2_pnr/base"
    try:
        sections = read_sections(reports / "6_signoff.rpt")
        routing = counts(
            section(sections, "routing"), "routing", ("signal nets", "unrouted nets", "failed routing checks")
        )
        cells = counts(section(sections, "cells"), "cells", ("standard cells", "macros"))
        figures = {
            "standard cells": cells["standard cells"],
            "macros": cells["macros"],
            "signal nets": routing["signal nets"],
            "unrouted nets": routing["unrouted nets"],
            "failed routing checks": routing["failed routing checks"],
            "router DRC violations": drc_errors(logs),
        }
        design_area, utilization = area(section(sections, "area"))
        slacks = {}
        for corner in CORNERS:
            for check in ("setup", "hold"):
                name = f"{check} {corner}"
                slacks[name] = slack(section(sections, name), name)
    except ReportError as error:
        print(f"pnr: FAIL {error}")
        return 1

    for name, value in figures.items():
        print(f"pnr: {name} {value:,}")
    print(f"pnr: design area {design_area:,.0f} um^2, {utilization:g}% of the core")
    for name, value in slacks.items():
        print(f"pnr: worst {name} slack {value:.1f} ps")

    failures = []
    if figures["unrouted nets"]:
        failures.append("unrouted nets")
    if figures["failed routing checks"]:
        failures.append("routing check")
    if figures["router DRC violations"]:
        failures.append("router DRC violations")
    failures += [f"{name} slack" for name, value in slacks.items() if value < 0]
    for failure in failures:
        print(f"pnr: FAIL {failure}")
    print(f"pnr: {'FAIL' if failures else 'pass'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
