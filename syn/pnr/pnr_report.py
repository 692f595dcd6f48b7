"""Sign-off figures of a finished OpenROAD flow run, read from its own logs and reports; exits
non-zero on a missing or unparsed figure, an unrouted net, a router DRC violation or a negative
setup or hold slack at any corner."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")


def fail(message):
    print(f"pnr: FAIL: {message}")
    sys.exit(1)


def metrics(path):
    if not path.is_file():
        fail(f"missing {path}")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as err:
        fail(f"unparsed {path}: {err}")


def metric(data, key, source):
    if key not in data:
        fail(f"{source} has no {key}")
    return data[key]


def wall_time_s(log_dir):
    """Sum of the stages' elapsed times (GNU time lines at the end of each step's log)."""
    total = 0.0
    logs = sorted(log_dir.glob("*.log"))
    for log in logs:
        m = re.search(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec", log.read_text())
        if m:
            total += int(m.group(1) or 0) * 3600 + int(m.group(2)) * 60 + float(m.group(3))
    if not logs or total == 0:
        fail(f"no stage times in {log_dir}")
    return total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, type=Path, help="the flow's WORK_HOME")
    parser.add_argument("--design", default="alb_lbist_pad")
    parser.add_argument("--platform", default="sky130hd")
    args = parser.parse_args()
    sub = Path(args.platform) / args.design / "base"
    logs = args.work / "logs" / sub
    reports = args.work / "reports" / sub

    route = metrics(logs / "5_2_route.json")
    drc = metric(route, "detailedroute__route__drc_errors", "5_2_route.json")
    final = metrics(logs / "6_report.json")
    util = metric(final, "finish__design__instance__utilization", "6_report.json")

    corner_file = reports / "6_corners.rpt"
    if not corner_file.is_file():
        fail(f"missing {corner_file}")
    slack = {}
    unrouted = None
    cells = None
    for line in corner_file.read_text().splitlines():
        fields = line.split()
        if len(fields) == 4 and fields[0] in CORNERS and fields[1] in ("setup", "hold"):
            slack[(fields[0], fields[1])] = (float(fields[2]), float(fields[3]))
        elif len(fields) == 4 and fields[0] == "unrouted":
            unrouted, nets = int(fields[1]), int(fields[3])
        elif len(fields) == 4 and fields[0] == "cells":
            cells, area = int(fields[1]), float(fields[3])
        elif line.strip():
            fail(f"unparsed line in {corner_file}: {line}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slack:
                fail(f"{corner_file} has no {corner} {check} slack")
    if unrouted is None or cells is None:
        fail(f"{corner_file} lacks the unrouted-net or the cell count")

    print(f"pnr: {cells} cells, {area:.0f} um2, utilisation {100 * util:.1f} %, "
          f"{nets - unrouted} of {nets} nets routed, {drc} DRC violations, "
          f"flow wall time {wall_time_s(logs) / 60:.1f} min")
    for corner in CORNERS:
        (wns, tns), (whs, ths) = slack[(corner, "setup")], slack[(corner, "hold")]
        print(f"pnr: {corner}: WNS {wns:+.3f} ns (TNS {tns:.3f}), WHS {whs:+.3f} ns (THS {ths:.3f})")

    problems = []
    if unrouted:
        problems.append(f"{unrouted} unrouted nets")
    if drc:
        problems.append(f"{drc} DRC violations")
    problems += [f"{c} {k} slack {s[0]:+.3f} ns" for (c, k), s in slack.items() if s[0] < 0]
    if problems:
        fail(", ".join(problems))
    print("pnr: PASS")


if __name__ == "__main__":
    main()
