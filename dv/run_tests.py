#!/usr/bin/env python3
# ============================================================================
# run_tests.py  Regression runner for the cocotb tests
# ============================================================================

import argparse
import hashlib
import json
import os
import re
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

DV = Path(__file__).resolve().parent
sys.path.insert(0, str(DV))
from jobserver import Queue, Slots  # noqa: E402
from testlist import COVERAGE_SKIP, TESTS  # noqa: E402

SIM_DRIVER = os.environ.get("SIM_DRIVER", str(DV.parent / "tools" / "sim"))
TEST_TIMES = DV / "test_times.json"


def build_key(test):
    return (test.top, test.filelists, tuple(sorted(test.params.items())), test.defines)


def call(command, cwd, timeout):
    """Run a command in its own process group; return (exit code, timed out)."""
    try:
        process = subprocess.Popen(command, cwd=cwd, start_new_session=True,
                                   stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    except OSError as error:
        return 127, False, str(error)
    try:
        output, _ = process.communicate(timeout=timeout)
        return process.returncode, False, output
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        return -1, True, output


# ============================================================================
# Build and run
# ============================================================================


def build(group_dir, test, args):
    command = [SIM_DRIVER, "build", "--simulator", args.simulator, "--dir", str(group_dir),
               "--top", test.top]
    command += [word for filelist in test.filelists for word in ("-f", filelist)]
    command += [f"-G{name}={value}" for name, value in test.params.items()]
    command += [f"-D{define}" for define in test.defines]
    if args.coverage:
        command.append("--coverage")
    code, timed_out, output = call(command, args.root, args.build_timeout)
    if code != 0:
        return "build timed out" if timed_out else f"build failed: {output.strip()}"
    return None


def run(group_dir, test, args):
    test_dir = group_dir / test.name
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    command = [SIM_DRIVER, "run", "--dir", str(group_dir), "--modules", ",".join(test.modules),
               "--results", str(results), "--log", str(test_dir / "sim.log"),
               "--seed", str(test.seed)]
    if test.random_init:
        command += ["--random-init", str(test.seed)]
    command += list(test.plusargs)

    start = time.monotonic()
    timeout = round(test.timeout * args.timeout_scale)
    code, timed_out, output = call(command, args.root, timeout)
    elapsed = time.monotonic() - start
    if timed_out:
        return "timeout", f"wall time-out after {timeout} s", elapsed, {}
    if not results.exists():
        return "no_results", f"no results ({output.strip()})", elapsed, {}

    cases = [case for case in ElementTree.parse(results).iter("testcase")
             if case.find("skipped") is None]
    failures = {case.get("name"): failure_messages(case) for case in cases}
    failures = {name: messages for name, messages in failures.items() if messages}
    if not cases:
        return "no_results", "no cocotb tests ran", elapsed, {}
    if failures:
        # The simulator driver exits non-zero on an error line it could not
        # charge to a test; such a run is a simulator error, whatever failed.
        stray = [line for line in output.splitlines()
                 if line.startswith("simulator error outside a test")]
        if code != 0 or stray:
            return ("sim_error", f"{len(failures)} of {len(cases)} failed: "
                    f"{', '.join(failures)}, and simulator error ({output.strip()})", elapsed,
                    failures)
        return ("fail", f"{len(failures)} of {len(cases)} failed: {', '.join(failures)}",
                elapsed, failures)
    if code != 0:
        return "sim_error", f"simulator error ({output.strip()})", elapsed, {}
    return "pass", f"{len(cases)} cocotb tests", elapsed, {}


def failure_messages(case):
    """Every failure message of a case.

    A failure or error element of cocotb gives its message (the exception
    text). One that tools/sim added for simulator error lines charged to the
    case (an RTL or checker assertion) has no type and lists those lines in
    its text, and each line counts as a message of its own.
    """
    messages = []
    for element in list(case.iter("failure")) + list(case.iter("error")):
        message = (element.get("message") or "").strip()
        if element.get("type") is None and element.text:
            messages += [line.strip() for line in element.text.splitlines() if line.strip()]
        else:
            messages.append(message or (element.text or "").strip())
    return messages


def known_failure(test, status, failures):
    """Why a known-issue test's failure is not the one its mark waives, or None when it is.

    The mark waives a failed run only: each failed case's every failure message
    must match the test's known_failure regex. A time-out, a simulator error,
    a run without results and a build error are never waived.
    """
    if not test.known_failure:
        return "known_issue without a known_failure pattern waives nothing"
    if status != "fail":
        return f"status {status} is not waived, only failed checks matching known_failure"
    pattern = re.compile(test.known_failure)
    for name, messages in failures.items():
        for message in messages:
            if not pattern.search(message):
                first = message.splitlines()[0] if message else "(no message)"
                return f"{name} failed with a message known_failure does not match: {first[:300]}"
    return None


# ============================================================================
# Scheduling
# ============================================================================


def load_costs(durations_file):
    """Seconds of each test and build, from the last run here or else the committed table."""
    costs = json.loads(TEST_TIMES.read_text()) if TEST_TIMES.exists() else {}
    if durations_file.exists():
        costs.update(json.loads(durations_file.read_text()))
    return costs


# ============================================================================
# Main
# ============================================================================


def main():
    parser = argparse.ArgumentParser(description="Run the regression.")
    parser.add_argument("-k", dest="pattern", help="run tests whose name matches this regex")
    parser.add_argument("-j", dest="jobs", type=int, default=os.cpu_count())
    parser.add_argument("--simulator", default="default",
                        help="default (the event simulator of tools/) or verilator")
    parser.add_argument("--coverage", action="store_true", help="line coverage (Verilator)")
    parser.add_argument("--all", action="store_true",
                        help="with --coverage, also the tests of COVERAGE_SKIP")
    parser.add_argument("--timeout-scale", type=float, default=1.0,
                        help="multiply each test's wall-clock time-out")
    parser.add_argument("--root", type=Path, default=DV.parent, help="source tree")
    parser.add_argument("--out", type=Path, help="build folder")
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--report", type=Path, help="write each test's status as JSON")
    parser.add_argument("--list", action="store_true")
    args = parser.parse_args()
    args.root = args.root.resolve()
    out = (args.out or args.root / "build" / ("sim" if args.simulator == "default" else
                                              f"sim-{args.simulator}")).resolve()

    selected = [test for test in TESTS if not args.pattern or re.search(args.pattern, test.name)]
    if args.coverage and not args.all:
        selected = [test for test in selected if test.name not in COVERAGE_SKIP]
    if args.list:
        for test in selected:
            print(test.name)
        return 0
    if not selected:
        print("0 passed, 0 failed")
        print("no test selected", file=sys.stderr)
        return 1

    # One build folder per distinct design, named after its first test
    groups = {}
    for test in selected:
        groups.setdefault(build_key(test), []).append(test)
    group_dirs = {}
    for key, members in groups.items():
        digest = hashlib.sha1(repr(key).encode()).hexdigest()[:6]
        group_dirs[key] = out / f"{members[0].name}-{digest}"

    # Costliest first, where the cost of a build includes its longest test
    out.mkdir(parents=True, exist_ok=True)
    durations_file = out / "durations.json"
    costs = load_costs(durations_file)

    def cost(test):
        return costs.get(test.name, test.timeout)

    build_errors = {}
    outcomes = {}
    build_times = {}
    queue = Queue(Slots(args.jobs))

    def run_job(test):
        def job():
            outcomes[test.name] = run(group_dirs[build_key(test)], test, args)
        return job

    def build_job(key):
        def job():
            start = time.monotonic()
            build_errors[key] = build(group_dirs[key], groups[key][0], args)
            build_times[f"build:{group_dirs[key].name}"] = round(time.monotonic() - start, 1)
            if build_errors[key] is None:
                for test in groups[key]:
                    queue.add(cost(test), run_job(test))
        return job

    for key, members in groups.items():
        longest = max(cost(test) for test in members)
        queue.add(costs.get(f"build:{group_dirs[key].name}", 0) + longest, build_job(key))
    queue.run()

    counts = {"pass": 0, "fail": 0, "known_pass": 0, "known_fail": 0}
    statuses = {}
    for test in selected:
        error = build_errors[build_key(test)]
        status, detail, elapsed, failures = (("build_error", error, 0.0, {}) if error
                                             else outcomes[test.name])
        statuses[test.name] = status
        passed = status == "pass"
        known = bool(test.known_issue)
        note = ""
        if known and passed:
            counts["known_pass"] += 1
            note = f"  [known issue, passed: {test.known_issue}]"
        elif known:
            why = known_failure(test, status, failures)
            if why is None:
                counts["known_fail"] += 1
                note = f"  [known issue: {test.known_issue}]"
            else:
                counts["fail"] += 1
                note = f"  [known issue not waived: {why}]"
        else:
            counts["pass" if passed else "fail"] += 1
        print(f"{'PASS' if passed else 'FAIL'}  {test.name:<32} {elapsed:7.1f} s  {detail}{note}")
        if not passed:
            print(f"      {group_dirs[build_key(test)] / test.name}")

    durations = json.loads(durations_file.read_text()) if durations_file.exists() else {}
    durations.update({name: round(outcome[2], 1) for name, outcome in outcomes.items()})
    durations.update(build_times)
    durations_file.write_text(json.dumps(durations, indent=2, sort_keys=True))
    if args.report:
        args.report.write_text(json.dumps(statuses, indent=2))
    print(f"known issues: {counts['known_fail']} failed, {counts['known_pass']} passed")
    print(f"{counts['pass']} passed, {counts['fail']} failed")
    return 1 if counts["fail"] else 0


if __name__ == "__main__":
    sys.exit(main())
