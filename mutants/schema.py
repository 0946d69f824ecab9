#!/usr/bin/env python3
# Guarded faults of the top-level rows in one copy

import argparse
import csv
import re
import sys
from dataclasses import dataclass
from pathlib import Path

from pyslang import syntax

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "mutants" / "table.csv"

# The selector is read from a file in the simulator's working folder, because the top-level
# testbench does not hand plusargs to the simulation
SELECT = "mutant_select"
SELECT_FILE = "mutant_select"

Kind = syntax.SyntaxKind

# Places whose expressions must be constant, or whose guard would not be the row's fault
CONSTANT_PLACES = {Kind.ParameterDeclaration, Kind.ParameterDeclarationStatement, Kind.TypeParameterDeclaration,
                   Kind.SimpleRangeSelect, Kind.AscendingRangeSelect, Kind.DescendingRangeSelect,
                   Kind.VariableDimension, Kind.RangeDimensionSpecifier, Kind.DataDeclaration,
                   Kind.NetDeclaration, Kind.FunctionDeclaration, Kind.TaskDeclaration, Kind.PortDeclaration,
                   Kind.ImplicitAnsiPort, Kind.EventControlWithExpression, Kind.ConcurrentAssertionMember,
                   Kind.ImmediateAssertStatement, Kind.AssertPropertyStatement, Kind.PropertyDeclaration,
                   Kind.ParameterValueAssignment}
ASSIGNMENTS = {Kind.AssignmentExpression, Kind.NonblockingAssignmentExpression}
STATEMENTS = {Kind.ContinuousAssign, Kind.ExpressionStatement, Kind.ConditionalPattern,
              Kind.NamedPortConnection, Kind.OrderedPortConnection, Kind.CaseStatement}


@dataclass
class Guard:
    row: str
    file: str
    start: int
    end: int
    text: str
    module_semi: int
    first_line: int
    last_line: int


def nodes(node):
    for child in node:
        if isinstance(child, syntax.SyntaxNode):
            yield child
            yield from nodes(child)


def span(node):
    return node.sourceRange.start.offset, node.sourceRange.end.offset


def ancestors(node):
    parent = node.parent
    while parent is not None:
        yield parent
        parent = parent.parent


def smallest_expression(tree, start, end):
    best = None
    for node in nodes(tree.root):
        if not isinstance(node, syntax.ExpressionSyntax):
            continue
        first, last = span(node)
        if first <= start and end <= last and first < last:
            if best is None or last - first < span(best)[1] - span(best)[0]:
                best = node
    return best


def expression_at(tree, start, end):
    for node in nodes(tree.root):
        if isinstance(node, syntax.ExpressionSyntax) and span(node) == (start, end):
            yield node


def place_problem(node):
    """Why the expression cannot take a run-time guard, or None"""
    for parent in ancestors(node):
        if parent.kind in CONSTANT_PLACES:
            return f"it sits in a {parent.kind.name} (constant or declaration context)"
        if parent.kind in (Kind.IfGenerate, Kind.CaseGenerate) and span(node)[0] < span(parent.condition)[1]:
            return "it sits in the condition of a generate construct"
        if parent.kind == Kind.LoopGenerate and span(node)[0] < span(parent.block)[0]:
            return "it sits in the header of a generate loop"
        if parent.kind == Kind.StandardCaseItem and span(node)[1] <= parent.colon.location.offset:
            return "it is a case item constant"
        if parent.kind in (Kind.CastExpression, Kind.SignedCastExpression) and span(node)[1] <= span(parent.right)[0]:
            return "it is the width or type of a cast"
        if parent.kind == Kind.ModuleDeclaration:
            return None
    return "it is not inside a module"


def module_semi(node):
    for parent in ancestors(node):
        if parent.kind == Kind.ModuleDeclaration:
            return parent.header.semi.location.offset
    return None


class Planner:
    def __init__(self, root):
        self.root = root
        self.trees = {}

    def tree(self, file):
        if file not in self.trees:
            text = (self.root / file).read_text()
            self.trees[file] = (text, syntax.SyntaxTree.fromText(text))
        return self.trees[file]

    def guard(self, row):
        """Returns (Guard, None) or (None, reason)"""
        text, tree = self.tree(row["file"])
        lines = text.split("\n")
        number = int(row["line"])
        if number > len(lines) or lines[number - 1] != row["old"]:
            return None, "its line no longer holds its old text"
        old, new = row["old"], row["new"]

        # Find the changed text of the line
        prefix = 0
        while prefix < min(len(old), len(new)) and old[prefix] == new[prefix]:
            prefix += 1
        suffix = 0
        while suffix < min(len(old), len(new)) - prefix and old[-1 - suffix] == new[-1 - suffix]:
            suffix += 1
        base = sum(len(line) + 1 for line in lines[:number - 1])
        start, end = base + prefix, base + len(old) - suffix
        inserted = new[prefix:len(new) - suffix]
        shift = len(inserted) - (end - start)
        mutant_text = text[:start] + inserted + text[end:]
        mutant_tree = syntax.SyntaxTree.fromText(mutant_text)
        if any(True for _ in tree.diagnostics) or any(True for _ in mutant_tree.diagnostics):
            return None, "the parser reports errors in its file"

        node = smallest_expression(tree, start, end)
        if node is None:
            return None, "its change lies in no expression"

        # Widen to the smallest expression that parses alike with the new text
        chosen = None
        while isinstance(node, syntax.ExpressionSyntax) and node.kind not in ASSIGNMENTS:
            first, last = span(node)
            parent_kind = node.parent.kind if node.parent is not None else None
            if any(match.parent is not None and match.parent.kind == parent_kind
                   for match in expression_at(mutant_tree, first, last + shift)):
                chosen = node
                break
            node = node.parent
        if chosen is None:
            return None, "no expression around its change parses alike with the new text"
        parent = chosen.parent
        if parent.kind in ASSIGNMENTS and span(chosen)[0] < parent.operatorToken.location.offset:
            return None, "its change is on the left side of an assignment"
        problem = place_problem(chosen)
        if problem:
            return None, problem

        first, last = span(chosen)
        old_expression = text[first:last]
        new_expression = mutant_text[first:last + shift]
        if "//" in old_expression or "/*" in old_expression:
            return None, "its expression holds a comment"

        # Keep the guard on the lines of the old expression, so that line numbers stay
        new_expression = re.sub(r"\n\s*", " ", new_expression)
        guarded = f"(({SELECT} == {int(row['id'])}) ? ({new_expression}) : ({old_expression}))"
        semi = module_semi(chosen)
        if semi is None:
            return None, "it is not inside a module"
        return Guard(row["id"], row["file"], first, last, guarded, semi,
                     text.count("\n", 0, first) + 1, text.count("\n", 0, last) + 1), None


def plan(rows, root=ROOT):
    """Guards of the rows that take one, and the reason of each row that keeps its own copy"""
    planner = Planner(root)
    guards = {}
    own = {}
    for row in rows:
        try:
            guard, reason = planner.guard(row)
        except OSError as error:
            guard, reason = None, f"its file cannot be read ({error})"
        if guard is None:
            own[row["id"]] = reason
            continue

        # Two guards must not overlap, so the later row keeps its own copy
        clash = [other for other in guards.values() if other.file == guard.file
                 and other.start < guard.end and guard.start < other.end]
        if clash:
            own[row["id"]] = f"its expression overlaps that of row {clash[0].row}"
            continue
        guards[row["id"]] = guard
    return guards, own


def selector_text():
    return (f" int unsigned {SELECT}; initial begin : {SELECT}_read int select_file; {SELECT} = 0;"
            f" select_file = $fopen(\"{SELECT_FILE}\", \"r\");"
            f" if (select_file != 0) begin void'($fscanf(select_file, \"%d\", {SELECT})); $fclose(select_file); end end")


def apply(work, guards):
    """Writes every guard into the copy under work, with the selector after each module header"""
    by_file = {}
    for guard in guards.values():
        by_file.setdefault(guard.file, []).append(guard)
    for file, items in by_file.items():
        path = work / file
        text = path.read_text()
        edits = [(guard.start, guard.end, guard.text) for guard in items]
        edits += [(semi + 1, semi + 1, selector_text()) for semi in sorted({guard.module_semi for guard in items})]
        for start, end, replacement in sorted(edits, reverse=True):
            text = text[:start] + replacement + text[end:]
        path.write_text(text)


def main():
    parser = argparse.ArgumentParser(description="Prints the guard of each top-level row, or why it keeps its own copy.")
    parser.add_argument("--ids", default="", help="comma-separated row ids instead of every top-level row")
    args = parser.parse_args()
    with TABLE.open() as handle:
        rows = [row for row in csv.DictReader(handle) if row["test"].startswith("test-top:")]
    if args.ids:
        rows = [row for row in rows if row["id"] in set(args.ids.split(","))]
    guards, own = plan(rows)
    for row in rows:
        if row["id"] in guards:
            guard = guards[row["id"]]
            print(f"row {row['id']} {guard.file}:{guard.first_line}: {guard.text}")
        else:
            print(f"row {row['id']} {row['file']}:{row['line']}: own copy, {own[row['id']]}")
    print(f"schema: {len(guards)} rows guarded, {len(own)} keep their own copy")
    return 0


if __name__ == "__main__":
    sys.exit(main())
