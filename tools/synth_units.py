#!/usr/bin/env python3
"""Worst setup slack per unit from a synthesis log, checked against zero, with the units under the early-warning
margin listed."""

import argparse
import re
import sys

ENDPOINT = re.compile(r"Endpoint (\S+), slack (-?\d+\.\d+)(?:, from (\S+))?$")
SUMMARY = re.compile(r"(area|worst slack|wns|tns) (.*)$")
NUMBER = re.compile(r"-?\d+(?:\.\d+)?$")
LIST_HEAD = re.compile(r"endpoints, at most (\d+)$")
LIST_END = "end of endpoints"
TOOL_MESSAGE = re.compile(r"(Note|Warning): ")
FLOW_NOTE = re.compile(r"Note: \[FLOW-04\d\]")
ESTIMATE = re.compile(r"Note: \[FLOW-040\] .*the clock of (\d+) ps is (?:met with (\d+) ps to spare|missed by (\d+) ps), "
                      r"by an estimate of the layout")
SUMMARY_KEYS = ("area", "worst slack", "wns", "tns")

# The report rounds every slack to four places
ROUNDING = 0.0001


class Log:
    def __init__(self):
        self.summary = {}
        self.notes = []
        self.estimate = None
        self.limit = None
        self.endpoints = []
        self.errors = []


def unit_of(name):
    for part in re.split(r"\.(?![^\[]*\])", name):
        if part.startswith("u_"):
            return part
    return "top"


def read_log(path):
    log = Log()
    in_list = False
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")

            # Endpoint list
            if in_list:
                if line == LIST_END:
                    in_list = False
                    continue
                match = ENDPOINT.match(line)
                if match:
                    log.endpoints.append((match.group(1), float(match.group(2)), match.group(3) or ""))
                elif line.strip() and not TOOL_MESSAGE.match(line):
                    log.errors.append(f"line {number}, in the endpoint list, does not parse: {line[:120]}")
                continue
            match = LIST_HEAD.match(line)
            if match:
                if log.limit is not None:
                    log.errors.append(f"line {number} starts a second endpoint list")
                log.limit = int(match.group(1))
                in_list = True
                continue

            # Summary and notes
            match = SUMMARY.match(line)
            if match:
                key, value = match.groups()
                if not NUMBER.match(value):
                    log.errors.append(f"line {number}, the {key} line, does not parse: {line[:120]}")
                elif key in log.summary and log.summary[key] != float(value):
                    log.errors.append(f"line {number} gives {key} a second value")
                else:
                    log.summary[key] = float(value)
                continue
            if line.startswith("Note: [FLOW-040]"):
                match = ESTIMATE.match(line)
                if match:
                    period, spare, missed = match.groups()
                    log.estimate = (int(period), int(spare) if spare else -int(missed))
                else:
                    log.errors.append(f"line {number}, the layout estimate, does not parse: {line[:120]}")
            if FLOW_NOTE.match(line):
                log.notes.append(line)
    if in_list:
        log.errors.append("the endpoint list has no closing line, so the log was cut short")
    return log


def check(log):
    failures = list(log.errors)
    for key in SUMMARY_KEYS:
        if key not in log.summary:
            failures.append(f"no {key} line")
    if log.limit is None:
        failures.append("no endpoint list")
    elif not log.endpoints:
        failures.append("the endpoint list is empty, so nothing was timed")
    elif len(log.endpoints) >= log.limit:
        failures.append(f"the endpoint list reached its limit of {log.limit}, so endpoints may be missing")
    if log.estimate is None:
        failures.append("no layout estimate (FLOW-040)")
    if failures:
        return failures

    # The list against the summary
    worst = min(slack for _, slack, _ in log.endpoints)
    negative = [slack for _, slack, _ in log.endpoints if slack < 0]
    if abs(worst - log.summary["worst slack"]) > ROUNDING:
        failures.append(f"the endpoint list's worst slack {worst:.4f} ps is not the reported {log.summary['worst slack']:.4f} ps")
    if abs(sum(negative) - log.summary["tns"]) > ROUNDING * (len(negative) + 1):
        failures.append(f"the negative slacks of the endpoint list add up to {sum(negative):.4f} ps, "
                        f"not the reported tns {log.summary['tns']:.4f} ps")

    # Timing
    if negative or log.summary["wns"] < 0 or log.summary["tns"] < 0:
        least = min(worst, log.summary["worst slack"], log.summary["wns"])
        failures.append(f"negative setup slack: {len(negative)} of {len(log.endpoints)} endpoints, worst {least:.1f} ps, "
                        f"tns {min(sum(negative), log.summary['tns']):.1f} ps")
    if log.estimate[1] < 0:
        failures.append(f"the layout estimate misses the clock of {log.estimate[0]} ps by {-log.estimate[1]} ps")
    return failures


def unit_table(log):
    units = {}
    for endpoint, slack, start in log.endpoints:
        entry = units.setdefault(unit_of(endpoint), {"worst": slack, "endpoint": endpoint, "start": start,
                                                     "count": 0, "violating": 0})
        entry["count"] += 1
        if slack < 0:
            entry["violating"] += 1
        if slack < entry["worst"]:
            entry.update(worst=slack, endpoint=endpoint, start=start)
    return units


def print_table(log, units, margin):
    for note in log.notes:
        print(note)
    summary = log.summary
    print(f"area {summary.get('area', '?')} um2, worst slack {summary.get('worst slack', '?')} ps, "
          f"total negative slack {summary.get('tns', '?')} ps, {len(log.endpoints)} endpoints")
    if log.estimate:
        print(f"layout estimate: {log.estimate[1]:+d} ps at the clock of {log.estimate[0]} ps")
    print(f"{'unit':<28} {'worst slack ps':>14} {'endpoints':>9} {'violating':>9}  {'check':<12} worst endpoint (from)")
    for unit, entry in sorted(units.items(), key=lambda item: item[1]["worst"]):
        state = "negative" if entry["worst"] < 0 else "under margin" if entry["worst"] < margin else "met"
        print(f"{unit:<28} {entry['worst']:>14.1f} {entry['count']:>9} {entry['violating']:>9}  {state:<12} "
              f"{entry['endpoint']} ({entry['start']})")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--margin", type=float, required=True, help="early-warning slack of every unit in ps")
    parser.add_argument("log")
    args = parser.parse_args()

    try:
        log = read_log(args.log)
    except OSError as error:
        print(f"FAIL: cannot read the synthesis log: {error}")
        return 1
    units = unit_table(log)
    print_table(log, units, args.margin)
    failures = check(log)
    for failure in failures:
        print(f"FAIL: {failure}")
    if failures:
        return 1

    # The margin is a figure to read, because a unit's slack moves between runs in which its text did not change
    under = [(unit, entry["worst"]) for unit, entry in units.items() if entry["worst"] < args.margin]
    for unit, worst in sorted(under, key=lambda item: item[1]):
        print(f"WARNING: {unit} keeps {worst:.1f} ps, under the {args.margin:g} ps margin")
    least = min(entry["worst"] for entry in units.values())
    print(f"PASS: no negative setup slack, every unit keeps at least {least:.1f} ps ({len(under)} under the "
          f"{args.margin:g} ps margin), and the layout estimate meets the clock by {log.estimate[1]} ps")
    return 0


if __name__ == "__main__":
    sys.exit(main())
