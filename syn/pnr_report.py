#!/usr/bin/env python3
"""Reads the layout flow's reports and prints the sign-off figures; fails on a missing report,
a missing figure, a line it cannot read, or a figure that misses sign-off."""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def fail(message):
    sys.exit(f"pnr_report: {message}")


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def metric(metrics, path, key):
    if key not in metrics:
        fail(f"{path} has no {key}")
    value = metrics[key]
    if not isinstance(value, (int, float)) or isinstance(value, bool):
        fail(f"{path}: {key} is {value!r}, not a number")
    return value


def slack(path, corner):
    text = read(path)
    if re.findall(r"^Corner: (\S+)\s*$", text, re.M) != [corner]:
        fail(f"{path}: no path at corner {corner}")
    found = re.findall(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)\s*$", text, re.M)
    if len(found) != 1:
        fail(f"{path}: {len(found)} slack lines, one expected")
    value, state = float(found[0][0]), found[0][1]
    if (value < 0) != (state == "VIOLATED"):
        fail(f"{path}: slack {value} marked {state}")
    return value


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_report.py LOG_DIR REPORTS_DIR")
    logs, reports = Path(sys.argv[1]), Path(sys.argv[2])
    final_path = logs / "6_report.json"
    final = json.loads(read(final_path))
    route_path = logs / "5_2_route.json"
    route = json.loads(read(route_path))

    cells = metric(final, final_path, "finish__design__instance__count__stdcell")
    taps = metric(final, final_path, "finish__design__instance__count__class:tap_cell")
    macros = metric(final, final_path, "finish__design__instance__count__macros")
    area = metric(final, final_path, "finish__design__instance__area")
    utilization = metric(final, final_path, "finish__design__instance__utilization")
    drc = metric(route, route_path, "detailedroute__route__drc_errors")

    # each stage that repairs hold counts the buffers it added
    hold_buffers = 0
    hold_stages = 0
    for path in sorted(logs.glob("*.json")):
        stage = json.loads(read(path))
        for key in stage:
            if key.endswith("__design__instance__count__hold_buffer"):
                hold_buffers += metric(stage, path, key)
                hold_stages += 1
    if hold_stages == 0:
        fail(f"no stage in {logs} counts its hold buffers")

    routed_text = read(reports / "6_routed.rpt").strip()
    match = re.fullmatch(r"all nets routed: ([01])", routed_text)
    if not match:
        fail(f"{reports / '6_routed.rpt'}: cannot read {routed_text!r}")
    routed = match.group(1) == "1"

    standard = cells - taps
    print(f"cells {standard:.0f} standard ({taps:.0f} tap cells and the fill left out), "
          f"{macros:.0f} macros, area {area:.1f} um^2, "
          f"utilization {100 * utilization:.1f}%")
    print(f"hold buffers {hold_buffers:.0f}, {100 * hold_buffers / standard:.1f}% of the standard cells")
    print(f"all nets routed: {'yes' if routed else 'no'}; router DRC violations: {drc:.0f}")
    misses = []
    if not routed:
        misses.append("unrouted nets")
    if drc != 0:
        misses.append(f"{drc:.0f} DRC violations")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            value = slack(reports / f"6_{check}_{corner}.rpt", corner)
            print(f"worst {check} slack at {corner}: {value:.1f} ps")
            if value < 0:
                misses.append(f"{check} at {corner}")
    if misses:
        fail("sign-off missed: " + ", ".join(misses))
    print("pnr_report: sign-off met")


main()
