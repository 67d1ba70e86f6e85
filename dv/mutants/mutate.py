#!/usr/bin/env python3
"""Candidate lines and fault operators for the mutant table.

  mutate.py candidates ROOT [DIR..] prints 'class<TAB>file<TAB>line' for every line a fault applies to, in the
                                   folders DIR under ROOT when given
  mutate.py table IN OUT SEED      reads drawn 'class file line' rows, picks each fault, appends rows to OUT
  mutate.py apply FILE LINE        replaces line LINE of FILE (a copy of the tree) by the text in $NEW_TEXT
  mutate.py relocate TABLE         moves a row whose line has moved to the one line of its file (or, when a module
                                   was split, of its folder) that still holds its old text, and lists the rows
                                   whose old text is gone or no longer unique
"""

import os
import random
import re
import sys
from pathlib import Path

# Fixed operator list, tried in this order from a rotating start, first occurrence only
OPERATORS = [
    ("eq_to_ne", r" == ", " != "),
    ("ne_to_eq", r" != ", " == "),
    ("lt_to_le", r" < ", " <= "),
    ("gt_to_ge", r" > ", " >= "),
    ("plus_to_minus", r" \+ ", " - "),
    ("minus_to_plus", r" - ", " + "),
    ("and_to_or", r" && ", " || "),
    ("or_to_and", r" \|\| ", " && "),
    ("invert_if", r"\bif \((.*)\) begin", r"if (!(\1)) begin"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("drop_not", r"!(?=[A-Za-z_(])", ""),
    ("drop_term", r" && !?[A-Za-z_][\w.]*(\[[^\]]*\])?", ""),
]

CONTROL = re.compile(r"\bif \(|\bcase\b|\?|valid|ready|state|_en\b|full|empty|count|ptr|gnt|req|pending|busy|"
                     r"flush|rst|&&|\|\||==|!=")
NOTE = "# Deliberate one-line test bugs, applied only to copies of the tree by dv/mutants/run.sh"
HEADER = "id\tfile\tline\told\tnew\tunit\tsuite\tstatus\ttest"
RESET_TEST = re.compile(r"\bif \(!i_rst_n\)")
SKIP = re.compile(r"^\s*(//|logic\b|localparam\b|parameter\b|input\b|output\b|typedef\b|import\b|module\b|"
                  r"function\b|`|assert\b|a_\w+\s*:)")


def units_of(path):
    """Unit and test suite for an RTL file."""
    parts = Path(path).parts
    folder, name = parts[1], Path(path).stem
    if name == "lh_lane_route":
        return "lane_route", "lane_route"
    if folder == "ts":
        return ("ts_rx" if name == "lh_ts_rx" else "msg_stamp"), "ts"
    if folder == "ptp" and name.startswith("lh_ptp_pdelay"):
        return "ptp_pdelay", ("pdelay_resp" if name.startswith("lh_ptp_pdelay_resp") else "pdelay_req")
    if folder == "ptp":
        unit = next(prefix for prefix in ("ptp_parse", "ptp_engine", "ts_tx") if name.startswith("lh_" + prefix))
        return unit, unit
    unit = {"match": "ab_match", "dma": "rec_dma"}.get(folder, folder)
    return unit, folder


def candidates(root, folders=()):
    root = Path(root)
    for path in sorted(root.glob("rtl/**/*.sv")):
        relative = path.relative_to(root)
        if folders and not any(relative.is_relative_to(folder) for folder in folders):
            continue
        if relative.parts[1] == "pkg" or path.name.endswith("_pkg.sv"):
            continue
        in_checks = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if text.strip().startswith("`ifndef SYNTHESIS"):
                in_checks = True
            if in_checks:
                if text.strip().startswith("`endif"):
                    in_checks = False
                continue
            code = text.split("//")[0]
            # Reset tests are left out: a fault there holds the whole unit in reset
            if SKIP.match(text) or not code.strip() or RESET_TEST.search(code):
                continue
            if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                continue
            kind = "control" if CONTROL.search(code) else "data"
            print(f"{kind}\t{relative}\t{number}")


def table(drawn, out, seed):
    rng = random.Random(seed)
    out = Path(out)
    lines = out.read_text().splitlines() if out.exists() else []
    notes = [line for line in lines if line.startswith("#")] or [NOTE]
    rows = [line for line in lines if line and not line.startswith("#")] or [HEADER]
    taken = {(row.split("\t")[1], row.split("\t")[2]) for row in rows[1:]}
    # Rows that left the table keep their ids retired, so numbering goes on from the highest id
    next_id = max([int(row.split("\t")[0][1:]) for row in rows[1:]], default=0) + 1
    for entry in Path(drawn).read_text().splitlines():
        _, file, line = entry.split("\t")
        if (file, line) in taken:
            continue
        text = Path(file).read_text().splitlines()[int(line) - 1]
        code, _, comment = text.partition("//")
        start = rng.randrange(len(OPERATORS))
        for step in range(len(OPERATORS)):
            _, pattern, replacement = OPERATORS[(start + step) % len(OPERATORS)]
            mutated, changed = re.subn(pattern, replacement, code, count=1)
            if changed and mutated != code:
                break
        else:
            continue
        new = mutated + ("//" + comment if comment else "")
        unit, suite = units_of(file)
        rows.append(f"M{next_id:02d}\t{file}\t{line}\t{text}\t{new}\t{unit}\t{suite}\tdrawn\t-")
        taken.add((file, line))
        next_id += 1
    out.write_text("\n".join(notes + rows) + "\n")


def apply(path, number):
    lines = Path(path).read_text().split("\n")
    lines[number - 1] = os.environ["NEW_TEXT"]
    Path(path).write_text("\n".join(lines))


def relocate(table):
    table = Path(table)
    out = []
    for row in table.read_text().splitlines():
        fields = row.split("\t")
        if row.startswith("#") or fields[0] == "id" or len(fields) < 8:
            out.append(row)
            continue
        file, line, old = fields[1], int(fields[2]), fields[3]
        lines = Path(file).read_text().split("\n") if Path(file).exists() else []
        if line <= len(lines) and lines[line - 1] == old:
            out.append(row)
            continue
        hits = [(file, number) for number, text in enumerate(lines, start=1) if text == old]
        if not hits:
            # A line that moved to another file of the same folder when a module was split
            for other in sorted(Path(file).parent.glob("*.sv")):
                other_lines = other.read_text().split("\n")
                hits += [(str(other), number) for number, text in enumerate(other_lines, start=1) if text == old]
        if len(hits) == 1:
            fields[1], fields[2] = hits[0][0], str(hits[0][1])
            print(f"{fields[0]}: {file} line {line} moved to {hits[0][0]} line {hits[0][1]}")
        else:
            print(f"{fields[0]}: {file} line {line} has {len(hits)} copies of its old text, left as it is")
        out.append("\t".join(fields))
    table.write_text("\n".join(out) + "\n")


if __name__ == "__main__":
    if sys.argv[1] == "candidates":
        candidates(sys.argv[2], sys.argv[3:])
    elif sys.argv[1] == "apply":
        apply(sys.argv[2], int(sys.argv[3]))
    elif sys.argv[1] == "relocate":
        relocate(sys.argv[2])
    elif sys.argv[1] == "table":
        table(sys.argv[2], sys.argv[3], int(sys.argv[4]))
    else:
        sys.exit(__doc__)
