#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : sign-off row of one layout run
# =============================================================================
import argparse
import json
import re
import sys
from pathlib import Path

COLUMNS = ("unit", "cells", "core_um2", "util", "macros", "setup_wc_ps", "setup_bc_ps",
           "hold_wc_ps", "hold_bc_ps", "drc", "unrouted", "flow_s")
CORNERS = ("WC", "BC")


def fail(message):
    print(f"pnr_report: FAILED, {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing {path}")
    return path.read_text()


def metric(metrics, path, key):
    if key not in metrics:
        fail(f"no {key} in {path}")
    return metrics[key]


def figure(text, path, key):
    match = re.search(rf"^{key} (-?[0-9.]+)$", text, re.MULTILINE)
    if not match:
        fail(f"no {key} in {path}")
    return float(match.group(1))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--run", required=True, type=Path, help="WORK_HOME of the run")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="base")
    args = parser.parse_args()

    logs = args.run / "logs" / args.platform / args.top / args.variant
    reports = args.run / "reports" / args.platform / args.top / args.variant
    results = args.run / "results" / args.platform / args.top / args.variant

    # Area and cells after filling
    path = logs / "6_report.json"
    finish = json.loads(read(path))
    cells = int(metric(finish, path, "finish__design__instance__count__stdcell"))
    core = float(metric(finish, path, "finish__design__core__area"))
    util = float(metric(finish, path, "finish__design__instance__utilization"))
    macros = int(metric(finish, path, "finish__design__instance__count__macros"))

    # Router violations, from its metric and its report
    path = logs / "5_2_route.json"
    drc = int(metric(json.loads(read(path)), path, "detailedroute__route__drc_errors"))
    path = reports / "5_route_drc.rpt"
    listed = len(re.findall(r"^\s*violation type:", read(path), re.MULTILINE))
    if listed != drc:
        fail(f"{path} lists {listed} violations, the router counted {drc}")

    # Sign-off slacks and unrouted nets
    path = reports / "6_signoff.rpt"
    text = read(path)
    setup = {corner: figure(text, path, f"setup_ws_{corner}") for corner in CORNERS}
    hold = {corner: figure(text, path, f"hold_ws_{corner}") for corner in CORNERS}
    unrouted = int(figure(text, path, "unrouted_nets"))

    # The reset exception must be gone from the constraints of sign-off.
    path = results / "6_final.sdc"
    if "set_false_path" in read(path):
        fail(f"{path} still holds a false path")

    # Run time as the sum of the stage logs
    seconds = 0.0
    stages = sorted(logs.glob("[1-6]_*.log"))
    if not stages:
        fail(f"no stage logs in {logs}")
    for stage in stages:
        match = re.search(r"Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)", stage.read_text())
        if not match:
            fail(f"no elapsed time in {stage}")
        hours, minutes, rest = match.groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(rest)

    row = (args.top, cells, f"{core:.1f}", f"{util:.3f}", macros,
           *(f"{setup[corner]:.1f}" for corner in CORNERS),
           *(f"{hold[corner]:.1f}" for corner in CORNERS),
           drc, unrouted, f"{seconds:.0f}")
    print(f"{COLUMNS[0]:<16}" + " ".join(f"{name:>11}" for name in COLUMNS[1:]))
    print(f"{row[0]:<16}" + " ".join(f"{str(value):>11}" for value in row[1:]))

    misses = []
    for corner in CORNERS:
        if setup[corner] < 0:
            misses.append(f"setup slack {setup[corner]} ps at {corner}")
        if hold[corner] < 0:
            misses.append(f"hold slack {hold[corner]} ps at {corner}")
    if drc > 0:
        misses.append(f"{drc} router violations")
    if unrouted > 0:
        misses.append(f"{unrouted} unrouted nets")
    if misses:
        print(f"pnr_report: {args.top} misses sign-off: {', '.join(misses)}")
        sys.exit(2)


if __name__ == "__main__":
    main()
