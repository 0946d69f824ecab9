#!/usr/bin/env python3
# Line, branch and cover point report of the test runs

import argparse
import fnmatch
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
KNOWN_FILE = ROOT / "dv" / "known_issues.txt"


class Verdicts:
    """Prints result lines and counts the failures that are not listed known issues"""

    def __init__(self):
        self.known = {}
        if KNOWN_FILE.exists():
            for line in KNOWN_FILE.read_text().splitlines():
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    self.known[name] = reason
        self.failed = 0
        self.known_failed = 0

    def passed(self, name, detail):
        print(f"PASS {name}: {detail}", flush=True)
        if name in self.known:
            print(f"known issue now passes, remove it from the list: {name}")

    def fail(self, name, detail):
        print(f"FAIL {name}: {detail}", flush=True)
        if name in self.known:
            print(f"  listed known issue, does not fail the target: {self.known[name]}")
            self.known_failed += 1
        else:
            self.failed += 1


def read_table(path):
    """Lines of a '|'-separated table, without comments"""
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        rows.append((number, [field.strip() for field in line.split("|")]))
    return rows


def read_exclusions(path):
    """Returns (file globs, {(file, line): text}); an entry whose text left its line fails"""
    globs, lines, stale = [], {}, []
    for number, fields in read_table(path):
        if len(fields) != 3 or not fields[2]:
            stale.append(f"{path.name}:{number}: expected 'PLACE | TEXT | REASON'")
            continue
        place, text, _ = fields
        if ":" not in place:
            globs.append(place)
            continue
        name, line = place.rsplit(":", 1)
        source = ROOT / name
        source_lines = source.read_text().splitlines() if source.exists() else []
        if not line.isdigit() or int(line) > len(source_lines) or source_lines[int(line) - 1].strip() != text:
            stale.append(f"{path.name}:{number}: {place} no longer reads '{text}'")
            continue
        lines[(name, int(line))] = text
    return globs, lines, stale


def parse_point(line):
    """One 'C' line of a coverage file: (fields, count)"""
    quoted, _, count = line[2:].rpartition("' ")
    fields = {}
    for item in quoted.lstrip("'").split("\x01")[1:]:
        key, _, value = item.partition("\x02")
        fields[key] = value
    return fields, int(count)


def merge(build_dir, kind):
    """Merges the run files of one build into one file and returns its path and the run count"""
    runs = sorted(str(path) for path in build_dir.glob("runs/*.dat") if path.name.endswith(".cover.dat") == (kind == "cover"))
    merged = build_dir / f"merged_{kind}.dat"
    if not runs:
        return None, 0
    # Merge in groups to keep the command line short
    parts = []
    for start in range(0, len(runs), 200):
        part = build_dir / f"part{len(parts)}.dat"
        subprocess.run(["verilator_coverage", "--write", str(part)] + runs[start:start + 200], check=True,
                       stdout=subprocess.DEVNULL)
        parts.append(str(part))
    subprocess.run(["verilator_coverage", "--write", str(merged)] + parts, check=True, stdout=subprocess.DEVNULL)
    for part in parts:
        Path(part).unlink()
    return merged, len(runs)


def measure_covers(merged):
    """Cover point counts by instance path below the top module"""
    covers = defaultdict(int)
    for line in merged.read_text(errors="replace").splitlines():
        if line.startswith("C '"):
            fields, count = parse_point(line)
            # Only the probes of dv/coverage, not the covers of the bound checkers
            if fields.get("t") == "user" and fields.get("f", "").startswith("dv/coverage/"):
                covers[".".join(fields.get("h", "").split(".")[2:])] += count
    return covers


def measure(merged, globs, excluded_lines):
    """Per source point counts, summed over instances"""
    points = defaultdict(int)
    for line in merged.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        fields, count = parse_point(line)
        kind = fields.get("t", "")
        name = fields.get("f", "")
        if kind not in ("line", "branch") or not name.startswith("rtl/"):
            continue
        if any(fnmatch.fnmatch(name, glob) for glob in globs):
            continue
        number = int(fields.get("l", "0"))
        if (name, number) in excluded_lines:
            continue
        points[(name, number, kind, fields.get("o", ""), fields.get("S", ""))] += count
    return points


def unit_of(name):
    parts = name.split("/")
    return parts[1] if len(parts) > 2 else parts[0]


def report_build(build, points, minimum, out, verdicts):
    totals = {"line": [0, 0], "branch": [0, 0]}
    units = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for (name, _, kind, _, _), count in points.items():
        for table in (totals, units[unit_of(name)]):
            table[kind][1] += 1
            table[kind][0] += 1 if count else 0

    print(f"coverage {build}: unit, lines hit of points, branches hit of points", flush=True)
    for unit in sorted(units):
        line, branch = units[unit]["line"], units[unit]["branch"]
        print(f"  {unit:8s} lines {percent(line):6.1f} % ({line[0]} of {line[1]})   "
              f"branches {percent(branch):6.1f} % ({branch[0]} of {branch[1]})")

    # Uncovered points with their source text, file by file
    with out.open("w") as handle:
        for (name, number, kind, label, _), count in sorted(points.items()):
            if count == 0:
                text = source_line(name, number)
                handle.write(f"{name}:{number}: {kind} {label}: {text}\n")
    print(f"coverage {build}: uncovered points in {shown(out)}")

    for kind, label in (("line", "lines"), ("branch", "branches")):
        value = percent(totals[kind])
        detail = f"{value:.1f} % ({totals[kind][0]} of {totals[kind][1]}, at least {minimum:g} %)"
        if totals[kind][1] and value >= minimum:
            verdicts.passed(f"coverage.{build}.{label}", detail)
        else:
            verdicts.fail(f"coverage.{build}.{label}", detail)


_SOURCES = {}


def source_line(name, number):
    if name not in _SOURCES:
        path = ROOT / name
        _SOURCES[name] = path.read_text().splitlines() if path.exists() else []
    lines = _SOURCES[name]
    return lines[number - 1].strip() if 0 < number <= len(lines) else "?"


def shown(path):
    return path.relative_to(ROOT) if path.is_relative_to(ROOT) else path


def percent(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else 0.0


def main():
    parser = argparse.ArgumentParser(description="Reports coverage of the test runs.")
    parser.add_argument("--data", required=True, help="folder with one folder of run files per build")
    parser.add_argument("--builds", nargs="+", default=["inline", "lookaside"])
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--points", required=True, help="cover points that must be hit")
    parser.add_argument("--suites", nargs="+", default=[], help="suites whose runs must be in the data")
    parser.add_argument("--min", type=float, default=90.0)
    args = parser.parse_args()

    data = Path(args.data).resolve()
    verdicts = Verdicts()

    # The suites that fed the data must all have run to the end
    ran = {}
    record = data / "suites.txt"
    if record.exists():
        for line in record.read_text().splitlines():
            suite, _, status = line.partition(" ")
            ran[suite] = status
    for suite in args.suites:
        if suite in ran:
            print(f"coverage: {suite} ran, {ran[suite]}")
        else:
            verdicts.fail("coverage.suites", f"{suite} has not run since the data was cleared (run make test first)")

    globs, excluded_lines, stale = read_exclusions(Path(args.exclude))
    for message in stale:
        verdicts.fail("coverage.exclusions", message)
    print(f"coverage: {len(globs)} excluded files or folders and {len(excluded_lines)} excluded lines")

    expected = defaultdict(list)
    for number, fields in read_table(Path(args.points)):
        if len(fields) != 3:
            verdicts.fail("coverage.points", f"{args.points}:{number}: expected 'NAME | BUILDS | WHAT IT COUNTS'")
            continue
        # Builds 'none': counted, and required in no build for the reason given
        for build in fields[1].split():
            expected[build].append(fields[0])
    listed = {name for names in expected.values() for name in names}

    for build in args.builds:
        build_dir = data / build
        merged, runs = merge(build_dir, "line")
        merged_covers, cover_runs = merge(build_dir, "cover")
        if merged is None or cover_runs != runs:
            verdicts.fail(f"coverage.{build}", f"{runs} line and {cover_runs} cover point files in {build_dir}")
            continue
        print(f"coverage {build}: {runs} runs merged into {shown(merged)} and {shown(merged_covers)}", flush=True)
        points = measure(merged, globs, excluded_lines)
        covers = measure_covers(merged_covers)
        report_build(build, points, args.min, build_dir / "uncovered.txt", verdicts)

        # Cover points, named by their instance path below the top
        for name in expected[build]:
            count = covers.get(name)
            if count is None:
                verdicts.fail(f"cover.{build}.{name}", "not in the data, so its probe is missing from the build")
            elif count == 0:
                verdicts.fail(f"cover.{build}.{name}", "never hit")
            else:
                verdicts.passed(f"cover.{build}.{name}", f"hit {count} times")
        for name in sorted(set(covers) - set(expected[build])):
            if name in listed:
                print(f"cover.{build}.{name}: hit {covers[name]} times, not required in this build")
            else:
                verdicts.fail(f"cover.{build}.{name}", f"counted but not listed in {Path(args.points).name}")

    print(f"coverage: {verdicts.failed} checks failed, {verdicts.known_failed} listed known issues failed")
    return 1 if verdicts.failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError, subprocess.CalledProcessError) as error:
        print(f"FAIL coverage.report: {type(error).__name__}: {error}")
        sys.exit(2)
