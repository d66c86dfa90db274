#!/usr/bin/env python3
# ============================================================================
# run.py  Apply each mutant to a copy of the RTL and run its test
# ============================================================================

import argparse
import csv
import json
import os
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
TABLE = HERE / "table.csv"
sys.path.insert(0, str(ROOT / "dv"))
from jobserver import Queue, Slots  # noqa: E402


def apply(row, tree):
    """Change the row's line in the copy; False if the line is gone."""
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    matches = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if number < len(lines) and lines[number].strip() == row["old"]:
        index = number
    elif len(matches) == 1:
        index = matches[0]
    else:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_one(row, out):
    tree = out / row["id"]
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", tree / "rtl")
    os.symlink(ROOT / "dv", tree / "dv")
    if not row["test"]:
        return "invalid", "no test named"
    if not apply(row, tree):
        return "invalid", "line gone"

    report = tree / "report.json"
    command = [sys.executable, str(ROOT / "dv" / "run_tests.py"), "--root", str(tree),
               "--out", str(tree / "sim"), "-j", "1", "-k", f"^{row['test']}$",
               "--report", str(report)]
    subprocess.run(command, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    status = json.loads(report.read_text()).get(row["test"]) if report.exists() else None
    if status == "fail":
        return "killed", ""
    if status == "pass":
        return "survived", row["waiver"]
    return "invalid", status or "runner gave no report"


def main():
    parser = argparse.ArgumentParser(
        description="Run each mutant of the table against its test. A mutant is killed only "
        "when the test fails, never by a build error or a wall time-out.")
    parser.add_argument("-k", dest="ids", help="comma-separated mutant ids")
    parser.add_argument("-j", dest="jobs", type=int, default=os.cpu_count())
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--table", type=Path, default=TABLE)
    args = parser.parse_args()

    if not args.table.exists():
        print(f"no mutant table at {args.table}", file=sys.stderr)
        return 1
    rows = list(csv.DictReader(args.table.open()))
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        print("no mutants selected", file=sys.stderr)
        return 1

    # Rows of the longest tests first
    times = ROOT / "dv" / "test_times.json"
    costs = json.loads(times.read_text()) if times.exists() else {}
    results = [None] * len(rows)
    queue = Queue(Slots(args.jobs))

    def job(index):
        def run():
            results[index] = run_one(rows[index], args.out.resolve())
        return run

    for index, row in enumerate(rows):
        queue.add(costs.get(row["test"], 0), job(index))
    queue.run()

    counts = {"killed": 0, "survived": 0, "waived": 0, "invalid": 0}
    for row, (status, note) in zip(rows, results):
        if status == "survived" and row["waiver"]:
            status = "waived"
        counts[status] += 1
        print(f"{status:<9} {row['id']:>3}  {row['file']}:{row['line']}  {row['operator']:<16} "
              f"{row['test']}  {note}")
    print(", ".join(f"{count} {name}" for name, count in counts.items()))
    return 1 if counts["survived"] or counts["invalid"] else 0


if __name__ == "__main__":
    sys.exit(main())
