#!/usr/bin/env python3
"""Counts the register file cells of an elaborated RAM wrapper against the expected mapping"""

import argparse
import collections
import json
import sys


def cells(node, found):
    """Adds the module name of every cell below node"""
    if isinstance(node, dict):
        if node.get("type") == "CELL":
            found[node.get("modName", "")] += 1
        for value in node.values():
            cells(value, found)
    elif isinstance(node, list):
        for value in node:
            cells(value, found)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--name", required=True, help="test name for the result line")
    parser.add_argument("--expect", required=True, help="MACRO:COUNT, or flops for no macro at all")
    parser.add_argument("tree", help="tree of verilator --json-only")
    args = parser.parse_args()

    print(f"test {args.name}: macro cells of the elaborated wrapper, expecting {args.expect}")
    try:
        with open(args.tree) as handle:
            tree = json.load(handle)
    except (OSError, ValueError) as error:
        print(f"FAIL {args.name}: cannot read {args.tree}: {error}")
        return 1
    found = collections.Counter()
    cells(tree, found)
    macros = {name: count for name, count in found.items() if name.startswith("fake")}
    if args.expect == "flops":
        expected = {}
    else:
        macro, _, count = args.expect.partition(":")
        expected = {macro: int(count)}
    print("  found " + (", ".join(f"{count} x {name}" for name, count in sorted(macros.items())) or "no macro"))
    if macros != expected:
        print(f"FAIL {args.name}: the mapping differs from {args.expect}")
        return 1
    print(f"PASS {args.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
