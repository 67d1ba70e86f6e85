#!/usr/bin/env python3
"""Layout table of every unit from the flow's reports."""

import argparse
import json
import re
import sys
from pathlib import Path

SECTIONS = {
    "cells": ["cells", "macros", "area", "utilization"],
    "routing": ["unrouted"],
    "timing": ["setup WC", "hold WC", "setup BC", "hold BC"],
    "reset": [],
}


class ReportError(Exception):
    pass


def read_figures(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    figures = {}
    section = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if words[0] == "section" and len(words) == 2:
            section = words[1]
            figures[section] = {}
            continue
        if section is None:
            raise ReportError(f"{path}:{number}: line outside a section: {line!r}")
        key, value = " ".join(words[:-1]), words[-1]
        if not key:
            raise ReportError(f"{path}:{number}: cannot parse {line!r}")
        if value not in ("none", "absent"):
            try:
                value = float(value)
            except ValueError:
                raise ReportError(f"{path}:{number}: cannot parse {line!r}") from None
        figures[section][key] = value
    for section, keys in SECTIONS.items():
        if section not in figures:
            raise ReportError(f"{path}: missing section {section}")
        for key in keys:
            if key not in figures[section]:
                raise ReportError(f"{path}: section {section} lacks {key}")
            if not isinstance(figures[section][key], float):
                raise ReportError(f"{path}: {section} {key} has no figure")
    return figures


def read_drc(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    metrics = json.loads(path.read_text())
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return int(metrics[key])


def read_equivalence(path):
    if not path.is_file():
        raise ReportError(f"missing equivalence result {path}")
    text = path.read_text().strip()
    if not re.fullmatch(r"\d+", text):
        raise ReportError(f"{path}: cannot parse {text!r}")
    return int(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder holding one folder per unit")
    parser.add_argument("units", nargs="+", help="NAME:TOP for each unit")
    args = parser.parse_args()

    header = ["unit", "cells", "macros", "area um2", "util %", "setup WC ps", "hold BC ps",
              "setup BC ps", "hold WC ps", "unrouted", "DRC", "equivalent", "result"]
    rows = []
    failed = 0
    for entry in args.units:
        name, _, top = entry.partition(":")
        folder = Path(args.out) / name
        try:
            figures = read_figures(folder / f"reports/asap7/{top}/base/unit_figures.rpt")
            drc = read_drc(folder / f"logs/asap7/{top}/base/5_2_route.json")
            equivalence = read_equivalence(folder / "equiv_exit")
        except ReportError as error:
            print(f"{name}: {error}", file=sys.stderr)
            rows.append([name] + ["-"] * (len(header) - 2) + ["no report"])
            failed += 1
            continue
        cells, timing = figures["cells"], figures["timing"]
        unrouted = int(figures["routing"]["unrouted"])
        slacks = [timing["setup WC"], timing["hold BC"], timing["setup BC"], timing["hold WC"]]
        good = unrouted == 0 and drc == 0 and equivalence == 0 and min(slacks) >= 0
        failed += not good
        rows.append([name, f"{cells['cells']:.0f}", f"{cells['macros']:.0f}", f"{cells['area']:.0f}",
                     f"{cells['utilization']:.1f}"] + [f"{slack:.1f}" for slack in slacks] +
                    [str(unrouted), str(drc), "yes" if equivalence == 0 else f"no ({equivalence})",
                     "met" if good else "missed"])
        reset = figures["reset"].get("reset_to_ready")
        if isinstance(reset, float):
            print(f"{name}: reset input to ready outputs, slow corner: {reset:.1f} ps")

    widths = [max(len(row[column]) for row in [header] + rows) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.rjust(width) for cell, width in zip(row, widths)))
    print(f"{len(rows) - failed} units met, {failed} missed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
