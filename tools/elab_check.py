#!/usr/bin/env python3
"""Fails the synthesis lint on any warning or error in its log that tools/elab_waivers.txt does not waive."""

import argparse
import fnmatch
import re
import sys
from pathlib import Path

MESSAGE = re.compile(r"^(Warning|Error): \[([A-Z]+-\d+)\] (?:(\S+?):(\d+): )?(.*)$")
SEVERE = re.compile(r"^\s*(warning|error|fatal)\b", re.IGNORECASE)


def read_waivers(path):
    """(code, location pattern, reason) per line: CODE FILE[:LINE] reason. A waiver needs a reason."""
    waivers = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split(None, 2)
        if len(words) < 3:
            raise ValueError(f"{path}:{number}: a waiver needs a code, a file and a reason")
        waivers.append((words[0], words[1], words[2]))
    return waivers


def waived_by(waivers, code, location):
    for waiver_code, pattern, reason in waivers:
        if waiver_code == code and fnmatch.fnmatch(location, pattern):
            return reason
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--waivers", required=True)
    parser.add_argument("log")
    args = parser.parse_args()

    waivers = read_waivers(args.waivers)
    log = Path(args.log)
    if not log.exists() or not log.read_text().strip():
        print(f"elab: {log} is missing or empty")
        return 1

    unwaived = waived = 0
    for line in log.read_text(errors="replace").splitlines():
        match = MESSAGE.match(line)
        if not match:
            if SEVERE.match(line):
                print(f"elab: unparsed message: {line}")
                unwaived += 1
            continue
        kind, code, path, number, _ = match.groups()
        location = f"{path}:{number}" if path else "-"
        reason = waived_by(waivers, code, location) if kind == "Warning" else None
        if reason:
            print(f"elab: waived {code} at {location}: {reason}")
            waived += 1
        else:
            print(f"elab: NOT WAIVED {line}")
            unwaived += 1

    print(f"elab: {unwaived} warning(s) or error(s) not waived, {waived} waived")
    return 1 if unwaived else 0


if __name__ == "__main__":
    sys.exit(main())
