#!/usr/bin/env python3
# ============================================================================
# check_coverage.py  Coverage gate on the merged regression results
# ============================================================================

import argparse
import fnmatch
import json
import re
import sys
from collections import defaultdict
from pathlib import Path

DV = Path(__file__).resolve().parent
sys.path.insert(0, str(DV))
from testlist import COVERAGE_SKIP, TESTS  # noqa: E402

LINE_GOAL = 90.0
BRANCH_GOAL = 90.0

# Every exclusion is listed with its reason in doc/coverage.rst, section 3.
# A rule names a file pattern and the kind of code it removes.
EXCLUSIONS = [
    ("rtl/aud_ram_sp.sv", "function",
     "macro tiling functions, evaluated during elaboration only"),
    ("rtl/aud_ram_1r1w.sv", "function",
     "macro tiling functions, evaluated during elaboration only"),
    ("rtl/*_pkg.sv", "function",
     "package functions, whose calls are counted at the caller"),
    ("rtl/*.sv", "assertions",
     "assertion code between `ifndef SYNTHESIS and its `endif"),
]

RECORD = re.compile(r"^C '(.*)' (\d+)$")
COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*cover\s+property\b", re.MULTILINE)
STATUS_RAN = {"pass", "fail", "sim_error"}


def unit_of(path):
    name = Path(path).name
    block = "rx_" if name.startswith("aud_rx_") else ""
    name = re.sub(r"^aud_(rx_)?", "", name)
    return block + re.split(r"[_.]", name)[0]


# Each block is gated on its own totals. The shared wrappers count with
# Aoudad-TM, whose tests exercise them fully.
def block_of(unit):
    return "rx" if unit.startswith("rx_") else "tm"


# ============================================================================
# Readers
# ============================================================================


def read_points(path):
    """Coverage records of one file as (fields, count); raise on a bad line."""
    points = []
    with open(path, errors="strict") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = RECORD.match(line)
            if not match:
                raise ValueError(f"{path}:{number}: not a coverage record")
            fields = {}
            for part in match.group(1).split("\001"):
                if not part:
                    continue
                key, sep, value = part.partition("\002")
                if not sep:
                    raise ValueError(f"{path}:{number}: field without a value")
                fields[key] = value
            if "f" not in fields or "t" not in fields:
                raise ValueError(f"{path}:{number}: record without file or type")
            points.append((fields, int(match.group(2))))
    if not points:
        raise ValueError(f"{path}: no coverage records")
    return points


def read_lcov(path):
    """Hit count of every (file, line) of an lcov file."""
    lines = {}
    current = None
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("SF:"):
                current = line[3:]
            elif line.startswith("DA:") and current is not None:
                number, count = line[3:].split(",")[:2]
                key = (current, int(number))
                lines[key] = max(lines.get(key, 0), int(count))
    return lines


# ============================================================================
# Exclusions
# ============================================================================


def excluded_lines(root, path):
    """Line numbers of a source file that the exclusion rules remove."""
    kinds = {kind for pattern, kind, _ in EXCLUSIONS if fnmatch.fnmatch(path, pattern)}
    if not kinds:
        return set()
    source = (root / path).read_text().splitlines()
    removed = set()
    function_start = None
    guard_depth = 0
    guard_start = None
    for number, text in enumerate(source, 1):
        code = text.split("//")[0]
        if "function" in kinds:
            if function_start is None and re.search(r"^\s*function\b", code):
                function_start = number
            if function_start is not None:
                removed.add(number)
                if re.search(r"\bendfunction\b", code):
                    function_start = None
        if "assertions" in kinds:
            if guard_start is None and re.match(r"\s*`ifndef\s+SYNTHESIS\b", code):
                guard_start = number
                guard_depth = 0
            if guard_start is not None:
                removed.add(number)
                if re.match(r"\s*`if(n?def)?\b", code):
                    guard_depth += 1
                elif re.match(r"\s*`endif\b", code):
                    guard_depth -= 1
                    if guard_depth == 0:
                        guard_start = None
    return removed


# ============================================================================
# Checks
# ============================================================================


def check_runs(out, report, tests, errors):
    statuses = json.loads(report.read_text()) if report.exists() else {}
    if not statuses:
        errors.append(f"no test report in {report}")
    files = []
    for test in tests:
        status = statuses.get(test.name, "not run")
        if status not in STATUS_RAN:
            errors.append(f"test {test.name} did not run ({status})")
        found = sorted(out.glob(f"*/{test.name}/results.dat"))
        if len(found) != 1:
            errors.append(f"test {test.name} left {len(found)} coverage files, expected 1")
            continue
        try:
            read_points(found[0])
        except (ValueError, UnicodeDecodeError) as error:
            errors.append(f"coverage file of {test.name} cannot be read: {error}")
        files.append(found[0])
    failed = sorted(name for name, status in statuses.items() if status in ("fail", "sim_error"))
    return files, failed


def code_coverage(root, merged, lcov):
    """Per-unit totals of lines and branches after the exclusions."""
    removed = {}

    def kept(path, number):
        if path not in removed:
            removed[path] = excluded_lines(root, path)
        return number not in removed[path]

    totals = defaultdict(lambda: [0, 0, 0, 0])
    dropped = [0, 0]
    for (path, number), count in lcov.items():
        if not path.startswith("rtl/"):
            continue
        if not kept(path, number):
            dropped[0] += 1
            continue
        unit = totals[unit_of(path)]
        unit[0] += 1
        unit[1] += count > 0

    branches = defaultdict(int)
    for fields, count in merged:
        if fields["t"] != "branch" or not fields["f"].startswith("rtl/"):
            continue
        key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
        branches[key] = max(branches[key], count)
    for (path, number, _, _), count in branches.items():
        if not kept(path, number):
            dropped[1] += 1
            continue
        unit = totals[unit_of(path)]
        unit[2] += 1
        unit[3] += count > 0
    return totals, dropped


def cover_points(root, merged):
    labels = []
    for source in sorted((root / "dv" / "cover").glob("*.sv")):
        labels += COVER_LABEL.findall(source.read_text())
    hits = defaultdict(int)
    for fields, count in merged:
        if fields["t"] == "user" and fields["f"].startswith("dv/cover/"):
            hits[fields.get("o", "")] += count
    return {label: hits.get(label) for label in labels}


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# ============================================================================
# Main
# ============================================================================


def main():
    parser = argparse.ArgumentParser(description="Check the merged coverage against the gate.")
    parser.add_argument("--root", type=Path, default=DV.parent)
    parser.add_argument("--runs", type=Path, required=True, help="build folder of the tests")
    parser.add_argument("--report", type=Path, required=True, help="test status JSON")
    parser.add_argument("--merged", type=Path, required=True)
    parser.add_argument("--lcov", type=Path, required=True)
    parser.add_argument("--units", type=Path, help="write the unit table here too")
    parser.add_argument("--all", action="store_true", help="the tests of COVERAGE_SKIP ran too")
    args = parser.parse_args()

    errors = []
    tests = [test for test in TESTS if args.all or test.name not in COVERAGE_SKIP]
    for name in sorted(COVERAGE_SKIP - {test.name for test in TESTS}):
        errors.append(f"COVERAGE_SKIP names {name}, which is not a test")
    files, failed = check_runs(args.runs, args.report, tests, errors)
    try:
        merged = read_points(args.merged)
        lcov = read_lcov(args.lcov)
    except (OSError, ValueError) as error:
        print(f"FAIL  merged coverage cannot be read: {error}")
        return 1

    totals, dropped = code_coverage(args.root, merged, lcov)

    def row(name, counts):
        lines, lines_hit, branch, branch_hit = counts
        return (f"{name:<10} {lines:>7} {lines_hit:>7} {percent(lines_hit, lines):>6.1f}%   "
                f"{branch:>7} {branch_hit:>7} {percent(branch_hit, branch):>6.1f}%")

    table = [f"{'Unit':<10} {'Lines':>7} {'Hit':>7} {'Cover':>7}   "
             f"{'Branch':>7} {'Hit':>7} {'Cover':>7}"]
    blocks = defaultdict(lambda: [0, 0, 0, 0])
    for unit in sorted(totals):
        blocks[block_of(unit)] = [a + b for a, b in zip(blocks[block_of(unit)], totals[unit])]
        table.append(row(unit, totals[unit]))
    for block in ("tm", "rx"):
        table.append(row(f"all {block}", blocks[block]))
    table.append(f"excluded: {dropped[0]} lines, {dropped[1]} branches")
    text = "\n".join(table)
    print(text)
    if args.units:
        args.units.write_text(text + "\n")

    for block in ("tm", "rx"):
        lines, lines_hit, branch, branch_hit = blocks[block]
        if not lines or not branch:
            errors.append(f"no RTL line or branch of block {block} in the merged coverage")
            continue
        if percent(lines_hit, lines) < LINE_GOAL:
            errors.append(f"{block} line coverage {percent(lines_hit, lines):.1f}% below "
                          f"{LINE_GOAL:.0f}%")
        if percent(branch_hit, branch) < BRANCH_GOAL:
            errors.append(f"{block} branch coverage {percent(branch_hit, branch):.1f}% below "
                          f"{BRANCH_GOAL:.0f}%")

    points = cover_points(args.root, merged)
    if not points:
        errors.append("no cover point found in dv/cover")
    print()
    print(f"{'Cover point':<24} {'Hits':>8}")
    for label, count in points.items():
        shown = "missing" if count is None else str(count)
        print(f"{label:<24} {shown:>8}")
        if not count:
            errors.append(f"cover point {label} not hit")

    print()
    print(f"{len(files)} coverage files from {len(tests)} tests")
    if not args.all:
        print(f"left out as listed in COVERAGE_SKIP: {len(TESTS) - len(tests)} tests")
    if failed:
        print(f"tests that failed but gave coverage: {', '.join(failed)}")
    for error in errors:
        print(f"FAIL  {error}")
    if not errors:
        print("PASS  coverage gate")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
