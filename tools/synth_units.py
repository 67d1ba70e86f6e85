#!/usr/bin/env python3
"""Worst setup slack per unit from a synthesis log (its one-line-per-endpoint path report).

A unit is the first instance in the endpoint's hierarchical name whose name starts with u_; endpoints at
the top's ports and registers are listed as 'top'. Fails if the log holds no endpoint lines.
"""

import re
import sys
from collections import OrderedDict

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)(?:, from (\S+))?")
SUMMARY = re.compile(r"^(wns|tns|area) (-?[\d.]+)")
NOTE = re.compile(r"^Note: \[FLOW-04[0-9]\]")


def unit_of(name):
    for part in re.split(r"\.(?![^\[]*\])", name):
        if part.startswith("u_"):
            return part
    return "top"


def main(path):
    units = OrderedDict()
    summary = {}
    notes = []
    endpoints = 0
    with open(path, errors="replace") as log:
        for line in log:
            match = ENDPOINT.match(line)
            if match:
                endpoint, slack, start = match.group(1), float(match.group(2)), match.group(3) or ""
                endpoints += 1
                unit = unit_of(endpoint)
                entry = units.setdefault(unit, {"worst": slack, "endpoint": endpoint, "start": start,
                                                "count": 0, "violating": 0})
                if entry["endpoint"] == endpoint and not entry["start"]:
                    entry["start"] = start
                entry["count"] += 1
                if slack < 0:
                    entry["violating"] += 1
                if slack < entry["worst"]:
                    entry.update(worst=slack, endpoint=endpoint, start=start)
                continue
            match = SUMMARY.match(line)
            if match:
                summary[match.group(1)] = match.group(2)
            elif NOTE.match(line):
                notes.append(line.strip())
    if not endpoints:
        print(f"no endpoint lines in {path}")
        return 1
    for note in notes:
        print(note)
    print(f"area {summary.get('area', '?')} um2, worst slack {summary.get('wns', '?')} ps, "
          f"total negative slack {summary.get('tns', '?')} ps, {endpoints} endpoints")
    print(f"{'unit':<28} {'worst slack ps':>14} {'endpoints':>9} {'violating':>9}  worst endpoint (from)")
    for unit, entry in sorted(units.items(), key=lambda item: item[1]["worst"]):
        print(f"{unit:<28} {entry['worst']:>14.1f} {entry['count']:>9} {entry['violating']:>9}  "
              f"{entry['endpoint']} ({entry['start']})")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
