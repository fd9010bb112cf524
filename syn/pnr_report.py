#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : routed-layout figures of each unit
# =============================================================================
"""Reads the flow's metrics of routed units and prints one row per unit.

Slacks are the flow's worst over both corners (WC and BC): the setup figure
is set by WC and the hold figure by BC. A unit passes with no negative setup
or hold slack and no DRC or antenna violation left by the detailed router.
A unit whose metrics are missing fails, so an unfinished run never reads as
a pass.
"""

import argparse
import json
import os
import sys

# metric, stage file, column heading, format
FIELDS = [
    ("timing__setup__ws", "6_report.json", "Setup WNS/ps", "{:.1f}"),
    ("timing__setup__tns", "6_report.json", "Setup TNS/ps", "{:.1f}"),
    ("timing__hold__ws", "6_report.json", "Hold WNS/ps", "{:.1f}"),
    ("route__drc_errors", "5_2_route.json", "DRC", "{:d}"),
    ("antenna__violating__nets", "5_2_route.json", "Antenna", "{:d}"),
    ("design__instance__count__stdcell", "6_report.json", "Cells", "{:d}"),
    ("design__core__area", "6_report.json", "Core/um2", "{:.0f}"),
    ("design__instance__utilization", "6_report.json", "Util/%", "{:.1f}"),
]

STAGE_PREFIX = {"6_report.json": "finish__", "5_2_route.json": "detailedroute__"}


def read_metric(log_dir, name, stage):
    path = os.path.join(log_dir, stage)
    with open(path) as handle:
        metrics = json.load(handle)
    key = STAGE_PREFIX[stage] + name
    if key not in metrics:
        raise KeyError(f"{key} missing in {path}")
    return metrics[key]


def unit_row(work, top):
    log_dir = os.path.join(work, "logs", "asap7", top, "base")
    values = {}
    for name, stage, _, _ in FIELDS:
        values[name] = read_metric(log_dir, name, stage)
    values["design__instance__utilization"] *= 100.0
    passed = (values["timing__setup__ws"] >= 0 and values["timing__hold__ws"] >= 0
              and values["route__drc_errors"] == 0 and values["antenna__violating__nets"] == 0)
    return values, passed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+", help="TOP=WORK_HOME of each routed unit")
    args = parser.parse_args()

    heading = ["Unit"] + [field[2] for field in FIELDS] + ["Result"]
    print("  ".join(f"{column:>13}" for column in heading))

    failed = 0
    for unit in args.units:
        top, _, work = unit.partition("=")
        try:
            values, passed = unit_row(work, top)
        except (OSError, KeyError, ValueError) as error:
            print(f"{top:>13}  missing: {error}")
            failed += 1
            continue
        cells = [field[3].format(values[field[0]]) for field in FIELDS]
        verdict = "pass" if passed else "FAIL"
        failed += 0 if passed else 1
        print("  ".join(f"{column:>13}" for column in [top] + cells + [verdict]))

    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
