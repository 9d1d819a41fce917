#!/usr/bin/env python3
"""Check the sign-off figures of one OpenROAD flow run from its metric files."""

import glob
import json
import os
import sys

# metric, test, what it means
REQUIRED = [
    ("finish__timing__setup__ws", lambda value: value >= 0, "setup slack over both corners"),
    ("finish__timing__hold__ws", lambda value: value >= 0, "hold slack over both corners"),
    ("detailedroute__route__drc_errors", lambda value: value == 0, "router DRC violations"),
]


def main():
    log_dir = sys.argv[1]
    metrics = {}
    for path in sorted(glob.glob(os.path.join(log_dir, "*.json"))):
        with open(path) as handle:
            try:
                data = json.load(handle)
            except json.JSONDecodeError:
                continue
        if isinstance(data, dict):
            metrics.update(data)
    failed = False
    for name, test, meaning in REQUIRED:
        if name not in metrics:
            print(f"{meaning}: no {name} in the run's metrics")
            failed = True
            continue
        value = float(metrics[name])
        verdict = "met" if test(value) else "NOT MET"
        failed |= not test(value)
        print(f"{meaning}: {value:g} ({verdict})")
    for name in sorted(metrics):
        if "unrouted" in name or name.endswith("__open"):
            value = float(metrics[name])
            verdict = "met" if value == 0 else "NOT MET"
            failed |= value != 0
            print(f"{name}: {value:g} ({verdict})")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
