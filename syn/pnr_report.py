#!/usr/bin/env python3
"""Layout summary of one top"""

import json
import math
import os
import sys

CORNERS = ("WC", "BC")

# Required metrics
# The flow itself stops at detailed routing when a net is left unrouted. The
# slack of each corner comes from syn/corner_report.tcl, which reads the
# parasitics for each corner, never from the flow's own slack metrics.
REQUIRED = {
    "6_report.json": [
        "finish__design__instance__count",
        "finish__design__instance__area",
        "finish__design__instance__utilization",
    ]
    + [
        f"finish__timing__{check}__{figure}__corner:{corner}"
        for check in ("setup", "hold")
        for figure in ("ws", "tns")
        for corner in CORNERS
    ],
    "5_2_route.json": [
        "detailedroute__route__drc_errors",
    ],
}

# Slack of a corner with no constrained path, as OpenSTA reports it
UNCONSTRAINED = 1e29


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
        if not isinstance(stage, dict):
            fail(f"{path} holds no metrics")
        missing = [key for key in keys if key not in stage]
        if missing:
            fail(f"{path} lacks {', '.join(missing)}")
        for key in keys:
            metrics[key] = number(path, key, stage[key])
    return metrics


# Take a metric as a finite number, never as a string or a placeholder
def number(path, key, value):
    if isinstance(value, bool) or not isinstance(value, (int, float)) or not math.isfinite(value):
        fail(f"{path} gives {key} as {value!r}, not a number")
    return value


# Find the path report of the corner script beside the logs of the same run
def path_report(logs_dir):
    parts = os.path.normpath(os.path.abspath(logs_dir)).split(os.sep)
    if "logs" in parts:
        index = len(parts) - 1 - parts[::-1].index("logs")
        parts[index] = "reports"
    return os.sep.join(parts + ["6_corner_paths.rpt"])


def main():
    if len(sys.argv) != 3:
        fail("usage: pnr_report.py TOP LOGS_DIR")
    top, logs_dir = sys.argv[1:]
    metrics = load_metrics(logs_dir)
    drc_errors = metrics["detailedroute__route__drc_errors"]
    if drc_errors != int(drc_errors):
        fail(f"router DRC count {drc_errors} is not a whole number")

    print(f"pnr report: {top}")
    print(f"  instances              {int(metrics['finish__design__instance__count'])}")
    print(f"  instance area          {metrics['finish__design__instance__area']:.1f} um2")
    print(f"  utilization            {100 * metrics['finish__design__instance__utilization']:.1f} %")
    print(f"  router DRC errors      {int(drc_errors)}")

    # Show the slack of each corner, then the worst over both
    problems = []
    for check in ("setup", "hold"):
        worst = None
        total = 0.0
        for corner in CORNERS:
            slack = metrics[f"finish__timing__{check}__ws__corner:{corner}"]
            corner_total = metrics[f"finish__timing__{check}__tns__corner:{corner}"]
            if abs(slack) >= UNCONSTRAINED:
                fail(f"{top} has no constrained {check} path at corner {corner}")
            print(f"  {check:<5} slack at {corner}      {slack:.1f} ps (total {corner_total:.1f} ps)")
            if slack < 0:
                problems.append(f"negative {check} slack at {corner}")
            worst = slack if worst is None else min(worst, slack)
            total = min(total, corner_total)
        print(f"  {check:<5} worst slack      {worst:.1f} ps (total {total:.1f} ps, worst corner)")

    if drc_errors != 0:
        problems.append("router DRC errors")
    if problems:
        print(f"  worst paths of each corner in {path_report(logs_dir)}")
        fail(f"{top} fails with {', '.join(sorted(set(problems)))}")


if __name__ == "__main__":
    main()
