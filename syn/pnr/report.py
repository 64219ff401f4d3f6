#!/usr/bin/env python3
"""Print the layout figures of each unit from the flow's reports, and fail on any miss."""

import argparse
import json
import re
import sys
from pathlib import Path

SIGNOFF_CORNER = re.compile(r"^corner (\S+) setup (-?[0-9.]+) hold (-?[0-9.]+)$")
SIGNOFF_UNROUTED = re.compile(r"^unrouted nets ([0-9]+)$")
CORNERS = ("WC", "BC")


def metric(path, key):
    values = json.loads(path.read_text())
    if key not in values:
        raise ValueError(f"{path}: no {key}")
    return float(values[key])


def slack(text):
    # a slack that rounds to -0.000 still misses
    value = float(text)
    return -1e-9 if value == 0 and text.startswith("-") else value


def signoff(path):
    corners = {}
    unrouted = None
    for line in path.read_text().splitlines():
        if match := SIGNOFF_CORNER.match(line):
            corners[match[1]] = (slack(match[2]), slack(match[3]))
        elif match := SIGNOFF_UNROUTED.match(line):
            unrouted = int(match[1])
        else:
            raise ValueError(f"{path}: cannot parse '{line}'")
    missing = [corner for corner in CORNERS if corner not in corners]
    if missing or unrouted is None:
        raise ValueError(f"{path}: no figures for {' '.join(missing) or 'unrouted nets'}")
    return corners, unrouted


def unit_figures(folder):
    unit = folder.name
    logs = folder / "flow/logs/asap7" / unit / "base"
    reports = folder / "flow/reports/asap7" / unit / "base"
    corners, unrouted = signoff(reports / "6_signoff.rpt")
    return {
        "area": metric(logs / "6_report.json", "finish__design__instance__area"),
        "util": 100 * metric(logs / "6_report.json", "finish__design__instance__utilization"),
        "corners": corners,
        "unrouted": unrouted,
        "drc": int(metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")),
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+", type=Path, help="a unit's build folder")
    args = parser.parse_args()

    header = f"{'unit':20}  area um2  util %   WC setup  WC hold   BC setup  BC hold  unrouted  DRC"
    print("layout figures, slack in ps\n" + header)
    failed = []
    for folder in args.units:
        try:
            figures = unit_figures(folder)
        except (OSError, ValueError) as error:
            print(f"{folder.name:20}  no figures: {error}")
            failed.append(folder.name)
            continue
        slacks = [slack for pair in (figures["corners"][c] for c in CORNERS) for slack in pair]
        print(f"{folder.name:20}  {figures['area']:8.0f}  {figures['util']:6.1f}  "
              + "  ".join(f"{slack:8.1f}" for slack in slacks)
              + f"  {figures['unrouted']:8d}  {figures['drc']:3d}")
        if min(slacks) < 0 or figures["unrouted"] or figures["drc"]:
            failed.append(folder.name)
    if failed:
        print(f"layout: failed: {' '.join(failed)}")
        return 1
    print("layout: every unit routed, no violation, no negative slack at either corner")
    return 0


if __name__ == "__main__":
    sys.exit(main())
