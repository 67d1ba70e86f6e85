#!/usr/bin/env python3
"""Merge the Verilator coverage of every suite and report line and branch coverage by RTL unit.

Each suite folder under --out holds what dv/scripts/coverage_suite.sh left there. The merged data go to
coverage.dat and coverage.info (lcov format), annotated sources to annotated/, the table to summary.txt, the
lines and branch arms not hit to uncovered.txt, and the points that the exclusion rules drop to excluded.txt.
Exits 1 when a suite could not be built or run, when a test failed that is not a known issue, when an exclusion
rule drops nothing, or when the total misses the target.
"""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from summarize_results import read_known, read_run  # noqa: E402

TARGET_PERCENT = 90.0
RTL_ROOT = "rtl/"
TOP_FILE_LIST = "rtl/lh_tsu.f"


def cpu_seconds(path):
    """User and system seconds from a time.txt ('wall W user U sys S'), 0 when there is none."""
    fields = path.read_text().split() if path.exists() else []
    values = dict(zip(fields[0::2], fields[1::2]))
    return float(values.get("user", 0)) + float(values.get("sys", 0))


def read_unsupported(path):
    unsupported = {}
    if path and Path(path).exists():
        for line in Path(path).read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                name, _, reason = line.partition(" ")
                if not reason.strip():
                    raise ValueError(f"{path}: suite {name} is listed without a reason")
                unsupported[name] = reason.strip()
    return unsupported


def read_file_list(path, seen=None):
    """RTL sources named by a file list and the lists it includes."""
    seen = set() if seen is None else seen
    files = []
    for line in Path(path).read_text().splitlines():
        words = line.split("//", 1)[0].split()
        if not words:
            continue
        if words[0] == "-f" and len(words) > 1:
            if words[1] not in seen:
                seen.add(words[1])
                files += read_file_list(words[1], seen)
        elif not words[0].startswith(("-", "+")):
            files.append(words[0])
    return files


STATEMENT_ARMS = {"if", "elsif", "else", "case"}
BRANCH_ARMS = STATEMENT_ARMS | {"cond_then", "cond_else"}


def read_points(path):
    """Coverage points of a Verilator coverage file: (fields, count) for each point."""
    points = []
    for raw in Path(path).read_text().splitlines():
        if raw.startswith("#") or not raw.strip():
            continue
        if not raw.startswith("C '") or "' " not in raw:
            raise ValueError(f"{path}: unparsed line {raw[:80]!r}")
        key, _, count = raw[3:].rpartition("' ")
        fields = dict(item.split("\x02", 1) for item in key.split("\x01")[1:])
        points.append((fields, int(count)))
    return points


def point_lines(fields):
    """Source lines of one point: its own line and the lines of the statements it counts."""
    lines = {int(fields["l"])}
    for span in filter(None, fields.get("S", "").split(",")):
        first, _, last = span.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_info_lines(path):
    """Lines and their hit state in an lcov info file: {(file, line): hit}."""
    lines = {}
    source = None
    for raw in Path(path).read_text().splitlines():
        if raw.startswith("SF:"):
            source = raw[3:]
        elif raw.startswith("DA:"):
            number, hits = raw[3:].split(",")[:2]
            lines[(source, int(number))] = int(hits) > 0
    return lines


def read_exclusions(path):
    """Rules of the exclusion file: (kind, file pattern, first text, last text, reason)."""
    rules = []
    for raw in Path(path).read_text().splitlines():
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in raw.split("|")]
        if len(parts) != 5 or parts[0] not in ("region", "return") or not parts[4]:
            raise ValueError(f"{path}: unparsed rule {raw!r}")
        if parts[0] == "region" and not (parts[2] and parts[3]):
            raise ValueError(f"{path}: region rule without its first and last line {raw!r}")
        rules.append(tuple(parts))
    return rules


class Sources:
    """Text of the source files, read once."""

    def __init__(self):
        self.files = {}

    def lines(self, name):
        if name not in self.files:
            self.files[name] = Path(name).read_text(errors="replace").splitlines()
        return self.files[name]

    def regions(self, name, first, last):
        """Line spans from a line containing `first` to the next line containing `last`."""
        spans = []
        start = None
        for number, text in enumerate(self.lines(name), 1):
            if start is None and first in text:
                start = number
            elif start is not None and last in text:
                spans.append((start, number))
                start = None
        return spans


RETURN = re.compile(r"(^|[:;]\s*|\bbegin\s+)return\b")


def is_return_arm(fields, sources):
    """An if, else or case arm whose statements include a return (the arms of ?: are counted as usual)."""
    if fields.get("o") not in STATEMENT_ARMS:
        return False
    header = int(fields["l"])
    body = point_lines(fields)
    if len(body) > 1:
        body.discard(header)
    text = sources.lines(fields["f"])
    return any(RETURN.search(text[number - 1].split("//")[0].strip()) for number in body if number <= len(text))


def excluding_rule(fields, rules, sources):
    """Index of the first rule that drops a point, or None."""
    name = fields["f"]
    for index, (kind, pattern, first, last, _) in enumerate(rules):
        if not fnmatch.fnmatch(name, pattern):
            continue
        if kind == "region":
            line = int(fields["l"])
            if any(start <= line <= end for start, end in sources.regions(name, first, last)):
                return index
        elif is_return_arm(fields, sources):
            return index
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def ranges(numbers):
    """Compact text for a sorted list of line numbers (12-15,20)."""
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in spans)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, help="coverage build folder, one subfolder per suite")
    parser.add_argument("--suites", required=True, help="every registered suite, space separated")
    parser.add_argument("--unsupported", help="suites that cannot run in Verilator, with reasons")
    parser.add_argument("--known", help="known-issues file")
    parser.add_argument("--exclusions", required=True, help="coverage exclusion rules")
    args = parser.parse_args()

    out = Path(args.out)
    unsupported = read_unsupported(args.unsupported)
    known = read_known(args.known)
    problems = []
    report = []
    data = []

    # Builds, runs and test outcomes
    builds = set()
    run_seconds = 0
    passed = failed = 0
    for suite in args.suites.split():
        if suite in unsupported:
            report.append(f"NOT RUN {suite}: {unsupported[suite]}")
            continue
        folder = out / suite
        code_file = folder / "exit_code"
        if not code_file.exists():
            problems.append(f"{suite}: no run found in {folder}")
            continue
        run_seconds += cpu_seconds(folder / "time.txt")
        if (folder / "build.txt").exists():
            builds.add(Path((folder / "build.txt").read_text().strip()))
        if code_file.read_text().strip() == "build":
            build_log = Path((folder / "build.txt").read_text().strip()) / "build.log"
            log = build_log.read_text(errors="replace").splitlines() if build_log.exists() else []
            first_error = next((line for line in log if "%Error" in line or "error:" in line), "see build.log")
            problems.append(f"{suite}: Verilator build failed: {first_error.strip()}")
            continue
        failures = []
        for test_id, outcome, detail in read_run(folder):
            if outcome == "pass":
                passed += 1
            elif outcome == "fail":
                failed += 1
                if test_id in known:
                    report.append(f"KNOWN FAIL {test_id}: {known[test_id]}")
                else:
                    failures.append(f"FAIL {test_id} ({detail[:160]})")
        problems += failures[:3]
        if len(failures) > 3:
            problems.append(f"FAIL {suite}: {len(failures) - 3} more tests failed, see {folder / 'sim.log'}")
        log = (folder / "sim.log").read_text(errors="replace").splitlines() if (folder / "sim.log").exists() else []
        errors = [line.strip() for line in log if line.startswith("%Error")]
        if errors:
            problems.append(f"{suite}: Verilator reported {errors[0]}")
        if (folder / "coverage.dat").exists():
            data.append(str(folder / "coverage.dat"))
        else:
            problems.append(f"{suite}: no coverage data written")

    build_seconds = sum(cpu_seconds(build / "time.txt") for build in builds)

    if not data:
        problems.append("no coverage data from any suite")
        print("\n".join(report + problems))
        return 1

    # Merge, with an lcov info file and annotated sources for reading
    merged = out / "coverage.dat"
    info = out / "coverage.info"
    subprocess.run(["verilator_coverage", "--write", str(merged), *data], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-min", "1", str(merged)],
                   check=True, stdout=subprocess.DEVNULL)

    # Points merged over instances and suites: a line is hit when any point that counts it was hit, and a
    # branch arm when it was taken in any instance
    points = read_points(merged)
    all_lines = defaultdict(bool)
    for fields, count in points:
        for number in point_lines(fields):
            all_lines[(fields["f"], number)] |= count > 0

    # The lines must be those that verilator_coverage wrote to the info file
    if read_info_lines(info) != dict(all_lines):
        problems.append(f"lines counted here differ from {info}")

    # Exclusions
    rules = read_exclusions(args.exclusions)
    sources = Sources()
    dropped = [0] * len(rules)
    excluded = []
    line_hits = defaultdict(bool)
    arm_hits = defaultdict(bool)
    for fields, count in points:
        name = fields["f"]
        if not name.startswith(RTL_ROOT):
            continue
        rule = excluding_rule(fields, rules, sources)
        if rule is not None:
            dropped[rule] += 1
            excluded.append(f"{name}:{fields['l']} {fields.get('o')} {fields.get('h')} count {count}: "
                            f"{rules[rule][0]} rule {rule + 1}")
            continue
        for number in point_lines(fields):
            line_hits[(name, number)] |= count > 0
        if fields.get("o") in BRANCH_ARMS:
            arm_hits[(name, int(fields["l"]), fields.get("n", ""), fields["o"])] |= count > 0

    (out / "excluded.txt").write_text("\n".join(sorted(excluded)) + "\n")
    for index, count in enumerate(dropped):
        if not count:
            problems.append(f"exclusion rule {index + 1} drops no point: {' | '.join(rules[index][:4])}")

    units = defaultdict(lambda: [0, 0, 0, 0])
    by_file = defaultdict(lambda: ([], []))
    for (name, number), hit in line_hits.items():
        if name.startswith(RTL_ROOT):
            figures = units[name.split("/")[1]]
            figures[0] += hit
            figures[1] += 1
            if not hit:
                by_file[name][0].append(number)
    for (name, number, _, arm), hit in arm_hits.items():
        if name.startswith(RTL_ROOT):
            figures = units[name.split("/")[1]]
            figures[2] += hit
            figures[3] += 1
            if not hit:
                by_file[name][1].append((number, arm))

    uncovered = []
    for name in sorted(by_file):
        lines, arms = sorted(by_file[name][0]), sorted(by_file[name][1])
        uncovered.append(f"{name}: {len(lines)} lines, {len(arms)} branch arms not hit")
        if lines:
            uncovered.append(f"  lines {ranges(lines)}")
        if arms:
            uncovered.append("  arms " + " ".join(f"{number}:{arm}" for number, arm in arms))
    (out / "uncovered.txt").write_text("\n".join(uncovered) + "\n")

    table = [f"{'unit':<10} {'lines':>19} {'branch arms':>19}"]
    totals = [0, 0, 0, 0]
    for unit in sorted(units):
        figures = units[unit]
        totals = [a + b for a, b in zip(totals, figures)]
        table.append(f"{unit:<10} {figures[0]:>6}/{figures[1]:<6} {percent(figures[0], figures[1]):>5.1f}% "
                     f"{figures[2]:>6}/{figures[3]:<6} {percent(figures[2], figures[3]):>5.1f}%")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    table.append(f"{'total':<10} {totals[0]:>6}/{totals[1]:<6} {line_total:>5.1f}% "
                 f"{totals[2]:>6}/{totals[3]:<6} {branch_total:>5.1f}%")

    # RTL files that no suite gave a coverage point
    covered_files = {name for name, _ in line_hits}
    silent = [name for name in read_file_list(TOP_FILE_LIST) if name not in covered_files]

    summary = table + [
        "",
        f"{passed} tests passed, {failed} failed; CPU time {build_seconds:.0f} s in {len(builds)} Verilator builds, "
        f"{run_seconds:.0f} s in runs",
        f"exclusions ({args.exclusions}), points dropped by each rule:"]
    summary += [f"  {count:>5}  {' | '.join(rule[:4])}" for rule, count in zip(rules, dropped)]
    summary += [
        "RTL files without coverage points: " + (" ".join(silent) if silent else "none"),
    ] + report
    target_met = line_total >= TARGET_PERCENT and branch_total >= TARGET_PERCENT
    summary.append(f"target {TARGET_PERCENT:.0f}% of lines and of branch arms: " + ("met" if target_met else "MISSED"))
    summary += problems
    (out / "summary.txt").write_text("\n".join(summary) + "\n")
    print("\n".join(summary))
    return 1 if problems or not target_met else 0


if __name__ == "__main__":
    sys.exit(main())
