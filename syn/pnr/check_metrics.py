#!/usr/bin/env python3

import json
import sys
from pathlib import Path

# Each rule: metrics file, key, comparison, limit. Slack keys are the worst over every corner.
RULES = [
    ("5_2_route.json", "detailedroute__route__drc_errors", "==", 0),
    ("5_2_route.json", "detailedroute__antenna__violating__nets", "==", 0),
    ("5_2_route.json", "detailedroute__flow__errors__count", "==", 0),
    ("6_report.json", "finish__timing__setup__ws", ">=", 0.0),
    ("6_report.json", "finish__timing__hold__ws", ">=", 0.0),
    ("6_report.json", "finish__timing__setup__tns", ">=", 0.0),
    ("6_report.json", "finish__timing__hold__tns", ">=", 0.0),
    ("6_report.json", "finish__timing__drv__setup_violation_count", "==", 0),
    ("6_report.json", "finish__timing__drv__hold_violation_count", "==", 0),
]


def main() -> int:
    if len(sys.argv) != 2:
        print("usage: check_metrics.py LOG_DIR", file=sys.stderr)
        return 2
    log_dir = Path(sys.argv[1])
    failures = 0
    loaded = {}
    for file_name, key, compare, limit in RULES:
        if file_name not in loaded:
            path = log_dir / file_name
            try:
                loaded[file_name] = json.loads(path.read_text())
            except (OSError, ValueError) as error:
                print(f"pnr: FAIL cannot read {path}: {error}")
                return 1
        metrics = loaded[file_name]
        if key not in metrics:
            print(f"pnr: FAIL {key} missing from {file_name}")
            failures += 1
            continue
        value = metrics[key]
        passed = value == limit if compare == "==" else value >= limit
        print(f"pnr: {'pass' if passed else 'FAIL'} {key} = {value} (needs {compare} {limit})")
        failures += 0 if passed else 1
    print(f"pnr: {len(RULES) - failures} of {len(RULES)} layout checks met")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
