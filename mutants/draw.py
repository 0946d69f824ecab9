#!/usr/bin/env python3
# Draw mutant lines across the units

import argparse
import csv
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "mutants" / "table.csv"
FIELDS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test"]

# Units, their file lists and the test that should catch their mutants
UNITS = {
    "pipe": ("rtl/core/pipe.f", "test-top"),
    "vector": ("rtl/core/vector.f", "test-top"),
    "lsu": ("rtl/core/lsu.f", "test-top"),
    "ldm": ("rtl/mem/ldm.f", "test-ldm"),
    "ccu": ("rtl/ccu/ccu.f", "test-ccu"),
    "host": ("rtl/host/host.f", "test-top"),
    "dma": ("rtl/dma/dma.f", "test-dma"),
    "pkt": ("rtl/pkt/pkt.f", "test-pkt"),
    "job": ("rtl/job/job.f", "test-job"),
}

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~(?![&|^])", ""),
    ("plus-to-minus", r"(?<![+'])\+(?![+:=])", "-"),
    ("minus-to-plus", r"(?<![-'])-(?![-:=>])", "+"),
    ("bitand-to-bitor", r"(?<![&])&(?![&=])", "|"),
    ("bitor-to-bitand", r"(?<![|])\|(?![|=])", "&"),
    ("xor-to-or", r"\^", "|"),
    ("lt-to-le", r"(?<![<])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![>-])>(?![>=])", ">="),
]
OPERATOR_PATTERNS = {name: (pattern, replacement) for name, pattern, replacement in OPERATORS}

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|stall|commit|kill|grant|pending|state|busy|full|empty|enable|_en|req|ack|hit|fault|issue|flush|redirect)\w*",
    re.IGNORECASE)
SKIP = re.compile(r"^\s*(for\s*\(|if\s*\(\(2 \*\*|//|`|import|module|endmodule|parameter|localparam|typedef|input|output|logic|wire|reg|bit|int|genvar|function|endfunction|task|endtask|package|endpackage|assert|assume|cover|property|endproperty|default|end|begin|else\s*$|\)|\(|\.|#)")


def unit_files(flist):
    files = []
    for line in (ROOT / flist).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("-") and not line.endswith("_pkg.sv"):
            files.append(line)
    return files


def searchable(code):
    # Keep bit ranges and sized casts out of reach, so a fault changes logic rather than a width
    code = re.sub(r"\[[^\[\]]*\]", lambda m: " " * len(m.group(0)), code)
    return re.sub(r"\w+'\(", lambda m: " " * len(m.group(0)), code)


def mutable_lines(path, only=None):
    """(number, kind) of each line of a file that a fault operator applies to"""
    lines = []
    for number, text in enumerate((ROOT / path).read_text().splitlines(), start=1):
        code = text.split("//")[0]
        if not code.strip() or SKIP.match(code) or (only and not only.search(code)):
            continue
        for name, pattern, replacement in OPERATORS:
            if re.search(pattern, searchable(code)):
                lines.append((number, "control" if CONTROL_WORDS.search(code) else "data"))
                break
    return lines


def candidates():
    rows = []
    for unit, (flist, test) in UNITS.items():
        for path in unit_files(flist):
            for number, kind in mutable_lines(path):
                rows.append((unit, kind, path, number, test, unit))
    return rows


def read_areas(path):
    """Areas of a draw over new code: name, file pattern and an optional pattern the line must match"""
    areas = []
    for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
        words = line.split("#", 1)[0].split(None, 2)
        if not words:
            continue
        if len(words) < 2:
            raise SystemExit(f"{path}:{number}: expected 'area files [line pattern]'")
        areas.append((words[0], words[1], re.compile(words[2].strip()) if len(words) == 3 else None))
    return areas


def area_candidates(areas, owners=None):
    """Candidate lines of the areas, each line in the first area that names it"""
    owner = {path: unit for unit, (flist, test) in UNITS.items() for path in unit_files(flist)}
    owner.update(owners or {})
    rows = []
    seen = set()
    for area, pattern, only in areas:
        # Packages hold types and constants, which the operators leave alone
        paths = sorted(str(path.relative_to(ROOT)) for path in ROOT.glob(pattern) if not path.name.endswith("_pkg.sv"))
        if not paths:
            raise SystemExit(f"draw: area {area} names no file ({pattern})")
        for path in paths:
            if path not in owner:
                raise SystemExit(f"draw: {path} of area {area} is in no unit's file list, so name its unit with --owner")
            unit = owner[path]
            for number, kind in mutable_lines(path, only):
                if (path, number) not in seen:
                    seen.add((path, number))
                    rows.append((unit, kind, path, number, UNITS[unit][1], area))
    return rows


def shuffled(items, seed):
    # Shuffle with shuf on a fixed random source so the draw can be repeated
    source = ROOT / "build" / "mutants" / "random-source"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((str(seed) * 100000).encode())
    text = "\n".join(f"{i}" for i in range(len(items))) + "\n"
    out = subprocess.run(["shuf", f"--random-source={source}"], input=text, capture_output=True,
                         text=True, check=True).stdout
    return [items[int(i)] for i in out.split()]


def operator_sites(name, code):
    """Matches of the named operator in a line's code, outside bit ranges and casts"""
    pattern = OPERATOR_PATTERNS[name][0]
    return list(re.finditer(pattern, searchable(code)))


def apply_operator(name, text, match):
    """The line with the named operator applied at one of its matches"""
    code, sep, comment = text.partition("//")
    return code[:match.start()] + OPERATOR_PATTERNS[name][1] + code[match.end():] + sep + comment


def mutate(path, number):
    text = (ROOT / path).read_text().splitlines()[number - 1]
    code = text.partition("//")[0]
    for name, pattern, replacement in OPERATORS:
        sites = operator_sites(name, code)
        if sites:
            return name, text, apply_operator(name, text, sites[0])
    raise ValueError(f"no operator applies to {path}:{number}")


def write_table(rows, append=False):
    with TABLE.open("a" if append else "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        if not append:
            writer.writeheader()
        writer.writerows(rows)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--units", default="", help="comma-separated units to draw for, all by default")
    parser.add_argument("--areas", default="", help="file of areas of new code to draw over instead of whole units")
    parser.add_argument("--owner", action="append", default=[], metavar="FILE=UNIT",
                        help="unit whose tests catch the rows of a shared file that no unit's file list holds")
    parser.add_argument("--dry-run", action="store_true", help="print the drawn rows without adding them")
    args = parser.parse_args()

    # Check the named owners of shared files
    owners = {}
    for item in args.owner:
        path, _, unit = item.partition("=")
        if unit not in UNITS or not (ROOT / path).is_file():
            raise SystemExit(f"draw: --owner {item} needs an existing file and one of the units {', '.join(UNITS)}")
        owners[path] = unit

    existing = []
    if TABLE.exists():
        with TABLE.open() as handle:
            existing = list(csv.DictReader(handle))
    taken = {(row["file"], int(row["line"])) for row in existing}

    # Take the candidate lines of whole units, or of the listed areas
    if args.areas:
        areas = read_areas(args.areas)
        groups = list(dict.fromkeys(area for area, pattern, only in areas))
        pool = [row for row in area_candidates(areas, owners) if (row[2], row[3]) not in taken]
    else:
        groups = args.units.split(",") if args.units else list(UNITS)
        pool = [row for row in candidates() if (row[2], row[3]) not in taken and row[0] in groups]
    for group in groups:
        kinds = [row[1] for row in pool if row[5] == group]
        print(f"draw: {group}: {kinds.count('control')} control and {kinds.count('data')} data lines free")

    # Draw half control and half data lines, then spread them over the units or areas
    drawn = []
    for kind in ("control", "data"):
        picks = shuffled([row for row in pool if row[1] == kind], args.seed)
        per_group = {}
        quota = -(-args.count // 2 // len(groups))
        for row in picks:
            if len([d for d in drawn if d[1] == kind]) == args.count // 2:
                break
            if per_group.get(row[5], 0) < quota:
                per_group[row[5]] = per_group.get(row[5], 0) + 1
                drawn.append(row)

    next_id = 1 + max((int(row["id"]) for row in existing), default=0)
    rows = []
    for unit, kind, path, number, test, group in drawn:
        operator, old, new = mutate(path, number)
        rows.append({"id": next_id, "unit": unit, "kind": kind, "file": path, "line": number,
                     "operator": operator, "old": old, "new": new, "test": test})
        where = unit if group == unit else f"{group} {unit}"
        print(f"drew mutant {next_id}: {where} {kind} {path}:{number} {operator}")
        next_id += 1
    if args.dry_run:
        print(f"draw: dry run, {len(rows)} rows not added")
        return 0
    write_table(rows, append=bool(existing))
    print(f"draw: added {len(rows)} rows to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
