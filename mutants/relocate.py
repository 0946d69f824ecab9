#!/usr/bin/env python3
# Find the mutant rows' lines again after an edit

import argparse
import csv
import difflib
import re
import subprocess
import sys

from draw import ROOT, TABLE, apply_operator, operator_sites, write_table

# Lines either side of a row's old line number that count as near it
NEAR = 40


def squeeze(text):
    return re.sub(r"\s+", "", text)


def code_of(text):
    return text.partition("//")[0]


def git_lines(revision, path):
    """A file's lines at a revision, or None where git or the file is missing"""
    try:
        proc = subprocess.run(["git", "show", f"{revision}:{path}"], cwd=ROOT, capture_output=True, text=True)
    except OSError:
        return None
    return proc.stdout.splitlines() if proc.returncode == 0 else None


def last_table_commit():
    try:
        proc = subprocess.run(["git", "log", "-1", "--format=%H", "--", str(TABLE.relative_to(ROOT))], cwd=ROOT,
                              capture_output=True, text=True)
    except OSError:
        return None
    return proc.stdout.strip() or None


class Stream:
    """The squeezed code of a file, with the line and column of every character"""

    def __init__(self, lines):
        chars = []
        self.where = []
        self.line_start = set()
        self.line_end = set()
        for number, line in enumerate(lines):
            first = len(chars)
            for column, char in enumerate(code_of(line)):
                if not char.isspace():
                    chars.append(char)
                    self.where.append((number, column))
            if len(chars) > first:
                self.line_start.add(first)
                self.line_end.add(len(chars))
        self.text = "".join(chars)

    def occurrences(self, target):
        """(start, fit, line) of each place the squeezed target stands, where a fit of 3 is one whole line"""
        found = []
        start = self.text.find(target)
        while start >= 0 and target:
            end = start + len(target)
            fit = (start in self.line_start) + (end in self.line_end)
            if fit == 2 and self.where[start][0] == self.where[end - 1][0]:
                fit = 3
            found.append((start, fit, self.where[start][0]))
            start = self.text.find(target, start + 1)
        return found


def fault_offset(row):
    """Squeezed offset of the row's fault in its old code, or None when its operator does not give its new text"""
    code = code_of(row["old"])
    want = squeeze(code_of(row["new"]))
    for match in operator_sites(row["operator"], code):
        if squeeze(code_of(apply_operator(row["operator"], row["old"], match))) == want:
            return len(squeeze(code[:match.start()]))
    return None


def best(candidates, expected):
    """The candidate most aligned to whole lines and then nearest the expected line, or None on a tie"""
    ranked = sorted(candidates, key=lambda c: (-c[1], abs(c[2] - expected)))
    if len(ranked) > 1 and (ranked[0][1], abs(ranked[0][2] - expected)) == (ranked[1][1], abs(ranked[1][2] - expected)):
        return None
    return ranked[0]


class Relocator:
    def __init__(self, bases):
        self.bases = bases
        self.current = {}
        self.streams = {}
        self.base_lines = {}
        self.maps = {}

    def lines(self, path):
        if path not in self.current:
            file = ROOT / path
            self.current[path] = file.read_text().splitlines() if file.exists() else None
            if self.current[path] is not None:
                self.streams[path] = Stream(self.current[path])
        return self.current[path]

    def anchor(self, row, target):
        """(place or None, how) by the diff from a revision whose line at the row's number holds its text,
        or None when no revision does"""
        index = int(row["line"]) - 1
        stream = self.streams[row["file"]]
        for base in self.bases:
            key = (base, row["file"])
            if key not in self.base_lines:
                self.base_lines[key] = git_lines(base, row["file"])
            old_lines = self.base_lines[key]
            if old_lines is None or index >= len(old_lines) or squeeze(code_of(old_lines[index])) != target:
                continue
            if key not in self.maps:
                matcher = difflib.SequenceMatcher(None, [squeeze(line) for line in old_lines],
                                                  [squeeze(line) for line in self.current[row["file"]]],
                                                  autojunk=False)
                self.maps[key] = matcher.get_opcodes()
            for tag, i1, i2, j1, j2 in self.maps[key]:
                if not i1 <= index < i2:
                    continue
                if tag == "equal":
                    number = j1 + index - i1
                    place = next((c for c in stream.occurrences(target) if c[2] == number and c[1] == 3), None)
                    return place, f"by the diff from {base[:12]}"
                # A reflowed or edited block: look for the text inside it
                window = [c for c in stream.occurrences(target) if j1 - 2 <= c[2] < j2 + 2]
                expected = j1 + (index - i1) * max(j2 - j1, 1) // max(i2 - i1, 1)
                return (best(window, expected) if window else None), f"in a changed block of the diff from {base[:12]}"
        return None

    def locate(self, row):
        """Returns (outcome, new row or None, how)"""
        lines = self.lines(row["file"])
        if lines is None:
            return "dropped", None, "its file is gone"
        target = squeeze(code_of(row["old"]))
        offset = fault_offset(row)
        if offset is None:
            return "error", None, f"operator {row['operator']} does not turn the old text into the new"
        stream = self.streams[row["file"]]
        expected = int(row["line"]) - 1
        everywhere = stream.occurrences(target)

        anchored = self.anchor(row, target)
        if anchored is not None:
            choice, how = anchored
            if choice is None:
                # The diff removed or rewrote the line, so only a text that stands once elsewhere is the same line
                if len(everywhere) != 1:
                    return "dropped", None, f"its line is gone {how.replace('a changed block of ', '')}"
                choice = everywhere[0]
                how = "by its text, once in the file"
        else:
            if not everywhere:
                return "dropped", None, "its line is gone"
            near = [c for c in everywhere if abs(c[2] - expected) <= NEAR]
            choice = None
            if near:
                choice = best(near, expected)
                how = f"by its text within {NEAR} lines"
            elif len(everywhere) == 1:
                choice = everywhere[0]
                how = "by its text, once in the file"
            if choice is None:
                places = ", ".join(str(c[2] + 1) for c in everywhere[:8])
                return "error", None, f"its text stands at lines {places} and none is nearest"

        # Apply the row's operator at the same place in the line that now holds the fault
        number, column = stream.where[choice[0] + offset]
        text = lines[number]
        match = next((m for m in operator_sites(row["operator"], code_of(text)) if m.start() == column), None)
        if match is None:
            return "error", None, f"no {row['operator']} site at line {number + 1} column {column + 1}"
        moved = dict(row, line=str(number + 1), old=text, new=apply_operator(row["operator"], text, match))
        if choice[1] == 3 and squeeze(code_of(moved["new"])) != squeeze(code_of(row["new"])):
            return "error", None, f"the new text at line {number + 1} differs from the row's beyond whitespace"
        if moved["line"] == row["line"] and moved["old"] == row["old"] and moved["new"] == row["new"]:
            return "kept", moved, how
        if choice[1] < 3:
            how += ", now part of a reflowed statement"
        return "moved", moved, how


def main():
    parser = argparse.ArgumentParser(description="Finds each mutant row's line again after the RTL was edited or formatted.")
    parser.add_argument("--base", action="append", default=[],
                        help="revision whose files the table matches, HEAD and the table's last commit by default")
    parser.add_argument("--dry-run", action="store_true", help="print the moves and drops without writing the table")
    args = parser.parse_args()

    bases = args.base or [base for base in ("HEAD", last_table_commit()) if base]
    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle))
    print(f"relocate: {len(rows)} rows, matched against {' and '.join(b[:12] for b in bases) or 'the text alone'}",
          flush=True)

    relocator = Relocator(bases)
    kept = []
    counts = {"kept": 0, "moved": 0, "dropped": 0, "error": 0}
    for row in rows:
        outcome, moved, how = relocator.locate(row)
        counts[outcome] += 1
        label = f"mutant {row['id']} {row['file']}:{row['line']}"
        if outcome == "moved":
            change = f"to line {moved['line']}" if moved["line"] != row["line"] else "in place"
            text = ", text reformatted" if squeeze(moved["old"]) == squeeze(row["old"]) and moved["old"] != row["old"] \
                else ", text changed" if moved["old"] != row["old"] else ""
            print(f"moved {label} {change} ({how}{text})")
        elif outcome == "dropped":
            print(f"dropped {label}: {how}")
        elif outcome == "error":
            print(f"FAIL {label}: {how}")
        if outcome in ("kept", "moved"):
            kept.append(moved)
        elif outcome == "error":
            kept.append(row)

    # Two rows must never land on one line
    seen = {}
    for row in kept:
        key = (row["file"], row["line"])
        if key in seen:
            print(f"FAIL mutant {row['id']}: lands on {row['file']}:{row['line']} with mutant {seen[key]}")
            counts["error"] += 1
        seen[key] = row["id"]

    print(f"relocate: {counts['kept']} kept, {counts['moved']} moved, {counts['dropped']} dropped, "
          f"{counts['error']} unresolved", flush=True)
    if counts["error"]:
        print("relocate: table left unchanged")
        return 1
    if args.dry_run:
        print("relocate: dry run, table left unchanged")
        return 0
    write_table(kept)
    print(f"relocate: wrote {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
