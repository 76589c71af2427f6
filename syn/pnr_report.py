#!/usr/bin/env python3
"""Layout summary of one top"""

import json
import os
import sys

# Required metrics
# The flow itself stops at detailed routing when a net is left unrouted.
REQUIRED = {
    "6_report.json": [
        "finish__timing__setup__ws",
        "finish__timing__setup__tns",
        "finish__timing__hold__ws",
        "finish__timing__hold__tns",
        "finish__design__instance__count",
        "finish__design__instance__area",
        "finish__design__instance__utilization",
    ],
    "5_2_route.json": [
        "detailedroute__route__drc_errors",
    ],
}


def fail(message):
    print(f"pnr report: {message}")
    sys.exit(1)


def load_metrics(logs_dir):
    metrics = {}
    for file_name, keys in REQUIRED.items():
        path = os.path.join(logs_dir, file_name)
        try:
            with open(path, encoding="utf-8") as metrics_file:
                stage = json.load(metrics_file)
        except (OSError, ValueError) as error:
            fail(f"cannot read {path}: {error}")
        missing = [key for key in keys if key not in stage]
        if missing:
            fail(f"{path} lacks {', '.join(missing)}")
        metrics.update(stage)
    return metrics


def main():
    if len(sys.argv) != 3:
        fail("usage: pnr_report.py TOP LOGS_DIR")
    top, logs_dir = sys.argv[1:]
    metrics = load_metrics(logs_dir)

    print(f"pnr report: {top}")
    print(f"  instances              {metrics['finish__design__instance__count']}")
    print(f"  instance area          {float(metrics['finish__design__instance__area']):.1f} um2")
    print(f"  utilization            {100 * float(metrics['finish__design__instance__utilization']):.1f} %")
    print(f"  router DRC errors      {metrics['detailedroute__route__drc_errors']}")

    # Show the worst slack over both corners
    problems = []
    for check in ("setup", "hold"):
        worst = float(metrics[f"finish__timing__{check}__ws"])
        total = float(metrics[f"finish__timing__{check}__tns"])
        print(f"  {check:<5} worst slack      {worst:.1f} ps (total {total:.1f} ps)")
        if worst < 0:
            problems.append(f"negative {check} slack")

    if int(metrics["detailedroute__route__drc_errors"]) != 0:
        problems.append("router DRC errors")
    if problems:
        fail(f"{top} fails with {', '.join(problems)}")


if __name__ == "__main__":
    main()
