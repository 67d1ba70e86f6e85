#!/usr/bin/env python3
"""Summarize cocotb runs: one folder per suite and seed, each with run.txt, exit_code, results.xml, sim.log
and time.txt, from the simulator in tools/ or from Verilator (dv/scripts/verilator_suite.sh).

A test fails if its results.xml entry failed, or if the simulator reported an error or failed assertion
while it ran. A run with no results, or a simulator exit code that no test accounts for, is a failure of the
run. Failures of tests named in the known-issues file are reported but do not fail the summary.
"""

import argparse
import re
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

RUNNING = re.compile(r"running (\S+) \(\d+/\d+\)")
# Errors of the simulator in tools/, and of Verilator ("[time] %Error: file:line: Assertion failed in ..." and the
# "%Error: file:line: Verilog $stop" that follows)
SIM_ERROR = re.compile(r"^(ERROR|FATAL):|^(\[\d+\] )?%(Error|Fatal)")


def read_known(path):
    known = {}
    if path and Path(path).exists():
        for line in Path(path).read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def read_run(folder):
    """Yield (test id, outcome, detail) for one run folder; outcome is pass, fail or skip."""
    folder = Path(folder)
    run_file = folder / "run.txt"
    if run_file.exists():
        suite, _, seed = run_file.read_text().split()[:3]
    else:
        suite, seed = folder.parent.name, folder.name
    label = f"{suite} seed {seed}"
    code_file = folder / "exit_code"
    exit_code = code_file.read_text().strip() if code_file.exists() else None
    if exit_code == "build":
        # a Verilator run whose shared build failed (verilator_suite.sh)
        build_file = folder / "build.txt"
        build = build_file.read_text().strip() if build_file.exists() else "its build folder"
        yield f"{suite}:(run)", "fail", f"{label}: Verilator build failed, see {build}/build.log"
        return
    if exit_code is not None:
        try:
            exit_code = int(exit_code)
        except ValueError:
            yield f"{suite}:(run)", "fail", f"{label}: unreadable exit code {exit_code!r}"
            return

    # Errors the simulator printed, by the test running at the time
    sim_errors = {}
    log = folder / "sim.log"
    if log.exists():
        current = None
        for line in log.read_text(errors="replace").splitlines():
            match = RUNNING.search(line)
            if match:
                current = match.group(1)
                continue
            if SIM_ERROR.match(line):
                sim_errors.setdefault(current, line.strip())

    results = folder / "results.xml"
    cases = []
    if results.exists():
        try:
            root = ET.parse(results).getroot()
            cases = list(root.iter("testcase"))
        except ET.ParseError as error:
            yield f"{suite}:(results)", "fail", f"{label}: results.xml unreadable ({error})"
            return
    if not cases:
        reason = "no results"
        if exit_code == 124 or exit_code == 137:
            reason = "wall-clock time-out, no results"
        elif exit_code not in (None, 0):
            reason = f"no results, simulator exit code {exit_code}"
        first_error = next(iter(sim_errors.values()), "")
        yield f"{suite}:(run)", "fail", f"{label}: {reason} {first_error}".strip()
        return

    accounted = False
    for case in cases:
        test = f"{case.get('classname')}.{case.get('name')}"
        test_id = f"{suite}:{test}"
        failure = case.find("failure")
        error = case.find("error")
        if case.find("skipped") is not None:
            yield test_id, "skip", label
        elif test in sim_errors:
            accounted = True
            yield test_id, "fail", f"{label}: {sim_errors[test]}"
        elif failure is not None or error is not None:
            node = failure if failure is not None else error
            message = (node.get("message") or "").splitlines()
            accounted = True
            yield test_id, "fail", f"{label}: {message[0][:200] if message else node.tag}"
        else:
            yield test_id, "pass", label
    if None in sim_errors:
        accounted = True
        yield f"{suite}:(run)", "fail", f"{label}: before any test: {sim_errors[None]}"
    if exit_code is None:
        yield f"{suite}:(run)", "fail", f"{label}: no exit code recorded"
    elif exit_code != 0 and not accounted:
        yield f"{suite}:(run)", "fail", f"{label}: simulator exit code {exit_code}"


def read_time(folder):
    """(wall, cpu) seconds from time.txt ('wall W user U sys S'), or None when the run recorded none."""
    path = Path(folder) / "time.txt"
    if not path.exists():
        return None
    fields = path.read_text().split()
    try:
        values = dict(zip(fields[0::2], map(float, fields[1::2])))
        return values["wall"], values["user"] + values["sys"]
    except (KeyError, ValueError):
        return None


def print_times(runs):
    """One line per run, longest CPU time first, then the total."""
    timed = []
    untimed = []
    for folder in runs:
        seconds = read_time(folder)
        if seconds is None:
            untimed.append(str(folder))
        else:
            timed.append((seconds[1], seconds[0], str(folder)))
    timed.sort(reverse=True)
    for cpu, wall, folder in timed:
        print(f"time {folder}: {wall:.0f} s wall, {cpu:.0f} s CPU")
    for folder in untimed:
        print(f"time {folder}: not recorded")
    if timed:
        total = sum(cpu for cpu, _, _ in timed)
        print(f"total CPU of {len(timed)} runs: {total:.0f} s ({total / 60:.1f} min)")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", help="known-issues file")
    parser.add_argument("runs", nargs="*", help="run folders")
    args = parser.parse_args()
    known = read_known(args.known)

    passed = failed = skipped = 0
    unexpected = []
    if not args.runs:
        print("no test runs given")
        unexpected.append("no runs")
    for folder in args.runs:
        for test_id, outcome, detail in read_run(folder):
            if outcome == "pass":
                passed += 1
                if test_id in known:
                    print(f"KNOWN ISSUE NOW PASSES {test_id} ({detail})")
            elif outcome == "skip":
                skipped += 1
            else:
                failed += 1
                if test_id in known:
                    print(f"KNOWN FAIL {test_id} ({detail}): {known[test_id]}")
                else:
                    print(f"FAIL {test_id} ({detail})")
                    unexpected.append(test_id)

    print_times(args.runs)
    if unexpected:
        print(f"{len(unexpected)} unexpected failure(s)")
    closing = f"{passed} passed, {failed} failed"
    if skipped:
        closing += f", {skipped} skipped"
    print(closing)
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
