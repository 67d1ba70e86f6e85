#!/usr/bin/env python3
"""What each suite adds to the merged line and branch coverage of the suites run under --out."""

import argparse
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from coverage_report import (BRANCH_ARMS, RTL_ROOT, Sources, cpu_seconds, excluding_rule,  # noqa: E402
                             percent, point_lines, read_exclusions, read_points)


def suite_hits(path, rules, sources):
    """Lines and branch arms of the RTL that one suite hit, and every line and arm it counted."""
    lines, arms = defaultdict(bool), defaultdict(bool)
    for fields, count in read_points(path):
        name = fields["f"]
        if not name.startswith(RTL_ROOT) or excluding_rule(fields, rules, sources) is not None:
            continue
        for number in point_lines(fields):
            lines[(name, number)] |= count > 0
        if fields.get("o") in BRANCH_ARMS:
            arms[(name, int(fields["l"]), fields.get("n", ""), fields["o"])] |= count > 0
    return lines, arms


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, help="coverage build folder, one subfolder per suite")
    parser.add_argument("--suites", required=True, help="suites to compare, space separated")
    parser.add_argument("--exclusions", required=True, help="coverage exclusion rules")
    parser.add_argument("--list", action="store_true", help="also list the lines and arms only one suite hit")
    args = parser.parse_args()

    rules = read_exclusions(args.exclusions)
    sources = Sources()
    out = Path(args.out)
    suites = args.suites.split()
    hits = {}
    for suite in suites:
        data = out / suite / "coverage.dat"
        if not data.exists():
            print(f"{suite}: no coverage data in {data}")
            return 1
        hits[suite] = suite_hits(data, rules, sources)

    # Merge of all suites, and for each suite what no other suite hit
    all_lines = set().union(*(lines.keys() for lines, _ in hits.values()))
    all_arms = set().union(*(arms.keys() for _, arms in hits.values()))
    hit_lines = defaultdict(set)
    hit_arms = defaultdict(set)
    for suite, (lines, arms) in hits.items():
        for key, hit in lines.items():
            if hit:
                hit_lines[key].add(suite)
        for key, hit in arms.items():
            if hit:
                hit_arms[key].add(suite)

    print(f"merge of {len(suites)} suites: lines {len(hit_lines)}/{len(all_lines)} "
          f"{percent(len(hit_lines), len(all_lines)):.1f}%, branch arms {len(hit_arms)}/{len(all_arms)} "
          f"{percent(len(hit_arms), len(all_arms)):.1f}%")
    print(f"{'suite':<14} {'lines hit':>10} {'arms hit':>10} {'own lines':>10} {'own arms':>10} {'run CPU s':>10}")
    for suite in suites:
        lines, arms = hits[suite]
        own_lines = sorted(key for key, who in hit_lines.items() if who == {suite})
        own_arms = sorted(key for key, who in hit_arms.items() if who == {suite})
        print(f"{suite:<14} {sum(lines.values()):>10} {sum(arms.values()):>10} {len(own_lines):>10} "
              f"{len(own_arms):>10} {cpu_seconds(out / suite / 'time.txt'):>10.0f}")
        if args.list:
            for name, number in own_lines:
                print(f"  line {name}:{number}")
            for name, number, _, arm in own_arms:
                print(f"  arm {name}:{number} {arm}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
