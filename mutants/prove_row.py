# Shared steps of the mutant equivalence proofs

import csv
import os
import signal
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "mutants" / "table.csv"


def load_row(row_id):
    """Returns the table row with this id, or None"""
    with TABLE.open() as handle:
        rows = [row for row in csv.DictReader(handle) if row["id"] == row_id]
    return rows[0] if len(rows) == 1 else None


def apply_fault(lines, row):
    """Puts the row's new text on its line; returns an error or None"""
    number = int(row["line"])
    if number > len(lines) or lines[number - 1] != row["old"]:
        return f"line {number} of {row['file']} no longer reads as the row's old text"
    lines[number - 1] = row["new"]
    return None


def descendants(root):
    children = {}
    for entry in Path("/proc").iterdir():
        if entry.name.isdigit():
            try:
                fields = (entry / "stat").read_text().rsplit(")", 1)[1].split()
            except OSError:
                continue
            children.setdefault(int(fields[1]), []).append(int(entry.name))
    found = []
    pending = [root]
    while pending:
        for child in children.get(pending.pop(), []):
            found.append(child)
            pending.append(child)
    return found


def run_bounded(command, cwd, timeout):
    """Runs a prover; returns its exit code and output, or None when it ran past the timeout"""
    proc = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    try:
        output, _ = proc.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        # The provers start their solvers in sessions of their own, so end every descendant by id
        for pid in [proc.pid] + descendants(proc.pid):
            try:
                os.kill(pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
        proc.communicate()
        return None
    return proc.returncode, output
