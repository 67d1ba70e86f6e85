#!/usr/bin/env python3
"""Names the shortest killing test of each row, from a search run of dv/mutants/run.sh --find.

  pick_tests.py --table FILE --out DIR [--seed N] [--write]

A killing test is one that failed in the row's whole-suite run. Its cost is its time in the baseline run of
the same suite and seed. Without --write the choice is only printed; with it the table's test column is set for
every row that a test killed, and left as it is for the others.
"""

import argparse
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "scripts"))
from summarize_results import read_run  # noqa: E402


def test_times(folder):
    """Seconds of each test (module.test) in one run folder's results.xml."""
    times = {}
    results = Path(folder) / "results.xml"
    if results.exists():
        for case in ET.parse(results).getroot().iter("testcase"):
            times[f"{case.get('classname')}.{case.get('name')}"] = float(case.get("time") or 0)
    return times


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--out", required=True, help="output folder of the search run")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--write", action="store_true")
    args = parser.parse_args()

    out = Path(args.out)
    lines = Path(args.table).read_text().splitlines()
    header = next(line for line in lines if line.startswith("id\t")).split("\t")
    column = {name: index for index, name in enumerate(header)}
    updated = []
    for line in lines:
        fields = line.split("\t")
        if line.startswith("#") or fields[0] == "id" or len(fields) != len(header):
            updated.append(line)
            continue
        row, suite = fields[column["id"]], fields[column["suite"]]
        run = out / row / "build" / "test" / suite / f"seed{args.seed}"
        base = out / "baseline" / "build" / f"{suite}.seed{args.seed}" / "test" / suite / f"seed{args.seed}"
        if fields[column["status"]] != "drawn" or not run.exists():
            updated.append(line)
            continue
        cost = test_times(base)
        killers = sorted({test_id.split(":", 1)[1] for test_id, outcome, _ in read_run(run) if outcome == "fail"}
                         - {"(run)", "(results)"})
        known = [test for test in killers if test in cost]
        if not known:
            print(f"{row} {suite}: no killing test with a baseline time ({' '.join(killers) or 'none failed'})")
            updated.append(line)
            continue
        best = min(known, key=lambda test: cost[test])
        others = ", ".join(f"{test} {cost[test]:.1f} s" for test in sorted(known, key=cost.get) if test != best)
        print(f"{row} {suite}: {best} ({cost[best]:.1f} s){'; also ' + others if others else ''}")
        fields[column["test"]] = best
        updated.append("\t".join(fields))

    if args.write:
        Path(args.table).write_text("\n".join(updated) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
