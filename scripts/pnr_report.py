#!/usr/bin/env python3
"""Summary of one layout run of the flow, with its pass or fail."""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec")


def fail(message):
    print(f"FAIL pnr_report: {message}")
    sys.exit(1)


def metrics(path, keys):
    if not path.is_file():
        fail(f"missing {path}")
    data = json.loads(path.read_text())
    for key in keys:
        if key not in data:
            fail(f"no {key} in {path}")
    return data


def main():
    if len(sys.argv) != 3:
        fail("usage pnr_report.py <flow work folder> <unit>")
    work = Path(sys.argv[1])
    unit = sys.argv[2]
    logs = work / "logs" / "asap7" / unit / "base"
    reports = work / "reports" / "asap7" / unit / "base"

    # AREA AND CELLS
    final = metrics(logs / "6_report.json", (
        "finish__design__instance__count__stdcell",
        "finish__design__instance__area__stdcell",
        "finish__design__instance__count__macros",
        "finish__design__instance__area__macros",
        "finish__design__instance__utilization"))
    route = metrics(logs / "5_2_route.json", ("detailedroute__route__drc_errors",))

    # SLACK PER CORNER
    slack = {}
    unrouted = None
    corners_report = reports / "6_corners.rpt"
    if not corners_report.is_file():
        fail(f"missing {corners_report}")
    for line in corners_report.read_text().splitlines():
        fields = line.split()
        if len(fields) >= 5 and fields[0] == "slack":
            corner, check, clock, value = fields[1:5]
            if value == "none":
                continue
            key = (corner, check)
            slack[key] = min(slack.get(key, float("inf")), float(value))
        elif len(fields) == 2 and fields[0] == "unrouted":
            unrouted = int(fields[1])
        else:
            fail(f"unparsed line in {corners_report}: {line}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slack:
                fail(f"no {check} slack at {corner} in {corners_report}")
    if unrouted is None:
        fail(f"no unrouted net count in {corners_report}")

    # RUN TIME
    seconds = 0.0
    steps = 0
    for log in sorted(logs.glob("*.log")):
        for line in log.read_text(errors="replace").splitlines():
            match = ELAPSED.match(line)
            if match:
                hours, minutes, secs = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                steps += 1
    if steps == 0:
        fail(f"no step times in {logs}")

    drc = int(route["detailedroute__route__drc_errors"])
    print(f"| Unit | Cells | Macros | Cell area (um2) | Macro area (um2) | Utilization | "
          f"WNS WC | WHS WC | WNS BC | WHS BC | DRC | Unrouted | Run time |")
    print("|---|---|---|---|---|---|---|---|---|---|---|---|---|")
    print(f"| {unit} | {final['finish__design__instance__count__stdcell']:,} | "
          f"{final['finish__design__instance__count__macros']} | "
          f"{final['finish__design__instance__area__stdcell']:,.0f} | "
          f"{final['finish__design__instance__area__macros']:,.0f} | "
          f"{100 * final['finish__design__instance__utilization']:.0f}% | "
          f"{slack[('WC', 'setup')]:+.1f} ps | {slack[('WC', 'hold')]:+.1f} ps | "
          f"{slack[('BC', 'setup')]:+.1f} ps | {slack[('BC', 'hold')]:+.1f} ps | "
          f"{drc} | {unrouted} | {seconds / 60:.0f} min |")

    misses = []
    if drc:
        misses.append(f"{drc} DRC violations")
    if unrouted:
        misses.append(f"{unrouted} unrouted nets")
    for (corner, check), value in sorted(slack.items()):
        if value < 0:
            misses.append(f"negative {check} slack at {corner}")
    if misses:
        print(f"FAIL pnr {unit}: " + ", ".join(misses))
        return 1
    print(f"PASS pnr {unit}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
