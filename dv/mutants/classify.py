#!/usr/bin/env python3
"""Outcome of one mutant from its test run folders: killed, survived, build-error, time-out or crash.

A failed test, a failed assertion or $error during a test, and the testbench's cycle watchdog are kills.
A build error, a wall-clock time-out or a crash with no test failure are not.
"""

import re
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

RUNNING = re.compile(r"running (\S+) \(\d+/\d+\)")


def classify(folder):
    folder = Path(folder)
    log = (folder / "sim.log").read_text(errors="replace") if (folder / "sim.log").exists() else ""
    code_text = (folder / "exit_code").read_text().strip() if (folder / "exit_code").exists() else ""
    code = int(code_text) if code_text else None
    if "WATCHDOG" in log:
        return "killed", "cycle watchdog"
    started = False
    for line in log.splitlines():
        if RUNNING.search(line):
            started = True
        elif started and re.match(r"^(ERROR|FATAL):", line):
            return "killed", line.strip()[:160]
    results = folder / "results.xml"
    if results.exists():
        try:
            cases = list(ET.parse(results).getroot().iter("testcase"))
        except ET.ParseError:
            cases = []
        for case in cases:
            if case.find("failure") is not None or case.find("error") is not None:
                return "killed", f"{case.get('classname')}.{case.get('name')} failed"
        if cases and code == 0:
            return "survived", f"{len(cases)} tests passed"
    if code in (124, 137):
        return "time-out", "wall-clock time-out"
    if not started:
        return "build-error", "no test started"
    return "crash", f"simulator exit code {code}"


def main():
    outcomes = [classify(folder) for folder in sys.argv[1:]]
    for wanted in ("killed", "build-error", "time-out", "crash", "survived"):
        for outcome, detail in outcomes:
            if outcome == wanted:
                print(f"{outcome}\t{detail}")
                return
    print("build-error\tno runs")


if __name__ == "__main__":
    main()
