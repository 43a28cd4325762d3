#!/usr/bin/env python3
# Test runner over the make fragments

import argparse
import os
import re
import concurrent.futures
import subprocess
import sys
import threading
import time

CLOSING = re.compile(r"^\s*(?:[\w.\-/]+:\s+)?(\d+) passed, (\d+) failed(?:, \d+ skipped)?\s*$")
FAIL_WORD = re.compile(r"fail", re.IGNORECASE)


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for line_no, line in enumerate(handle, 1):
            words = line.split(None, 1)
            if not words or words[0].startswith("#"):
                continue
            if len(words) < 2:
                sys.exit(f"test: {path}:{line_no}: known issue '{words[0]}' has no reason")
            known[words[0]] = words[1].strip()
    return known


def mentions(line, name):
    return re.search(r"(?<![\w])" + re.escape(name) + r"(?![\w])", line) is not None


QUIET = re.compile(r"^\s*(\S*ccache\s+)?(c\+\+|g\+\+|clang\+\+)\s|^\s*(ar|rm|echo)\s")
print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def run_suite(suite, build, make):
    # Build the command of one suite
    if suite == "onnx-check":
        name = suite
        command = [make, "--no-print-directory", "onnx-check", "ONNX_REUSE=1", f"BUILD={build}"]
        fragment = None
    else:
        fragment, name = suite.rsplit(":", 1)
        command = [make, "--no-print-directory", "-k", "-f", fragment, name, f"BUILD={build}"]

    log_path = os.path.join(build, "test", f"{name}.log")
    say(f"test: {name}: started ({' '.join(command)}), log {log_path}")
    if fragment is not None and not os.path.exists(fragment):
        say(f"test: {name}: FAILED, fragment {fragment} is expected but missing")
        return name, [], 1, 0.0, "fragment missing"

    # Run it, echoing its output less the compiler command lines
    start = time.monotonic()
    lines = []
    with open(log_path, "w") as log, subprocess.Popen(
            command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
            errors="replace") as process:
        for line in process.stdout:
            log.write(line)
            line = line.rstrip("\n")
            lines.append(line)
            if not QUIET.search(line):
                say(f"  [{name}] {line}")
    elapsed = time.monotonic() - start
    say(f"test: {name}: finished, exit {process.returncode} ({elapsed:.0f} s)")
    return name, lines, process.returncode, elapsed, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("suites", nargs="+")
    args = parser.parse_args()
    make = os.environ.get("MAKE", "make")
    known = read_known(args.known)
    os.makedirs(os.path.join(args.build, "test"), exist_ok=True)

    # Start without a stale independent-check file
    stale = os.path.join(args.build, "onnx_check.txt")
    if os.path.exists(stale):
        os.remove(stale)

    passed = 0
    failed = 0
    known_failed = 0
    failures = []
    known_seen = set()
    timing = []
    # Run the suites in parallel, and the independent check after them
    first = [suite for suite in args.suites if suite != "onnx-check"]
    last = [suite for suite in args.suites if suite == "onnx-check"]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda suite: run_suite(suite, args.build, make), first))
    outcomes += [run_suite(suite, args.build, make) for suite in last]

    for name, lines, status, elapsed, problem in outcomes:
        timing.append((name, elapsed))

        # Count the closing lines of the suite
        suite_passed = 0
        suite_failed = 0
        for line in lines:
            match = CLOSING.match(line)
            if match:
                suite_passed += int(match.group(1))
                suite_failed += int(match.group(2))
        if problem is None and suite_passed + suite_failed == 0:
            problem = f"exited {status} and reported no test"
        elif problem is None and status != 0 and suite_failed == 0:
            problem = f"exited {status} after reporting no failure"
        if problem is not None:
            suite_failed += 1

        # Count the independent check as one test
        if name == "onnx-check":
            suite_passed, suite_failed = (1, 0) if suite_failed == 0 else (0, 1)

        # Attribute failures to known issues named on a failing line
        suite_known = set()
        if name in known:
            suite_known.add(name)
        for line in lines:
            if FAIL_WORD.search(line):
                suite_known.update(issue for issue in known if mentions(line, issue))
        known_seen.update(suite_known)
        unknown = suite_failed - len(suite_known) if name not in known else 0
        counted_known = suite_failed - max(unknown, 0)

        passed += suite_passed
        failed += suite_failed
        known_failed += counted_known
        verdict = "passed" if suite_failed == 0 else (
            "known failures only" if unknown <= 0 else "FAILED")
        detail = f", {problem}" if problem else ""
        say(f"test: {name}: {suite_passed} passed, {suite_failed} failed{detail}, "
            f"{verdict} ({elapsed:.0f} s)")
        if unknown > 0:
            failures.append(name)

    # Report known issues
    for issue in sorted(known_seen):
        print(f"test: known failure {issue}: {known[issue]}")
    # Leave the formal jobs of the list to make formal
    for issue in sorted(set(known) - known_seen):
        if issue.startswith("ud_formal_"):
            continue
        print(f"test: known issue {issue} did not fail in this run; remove it from {args.known}")
    print("test: times " + ", ".join(f"{name} {elapsed:.0f} s" for name, elapsed in timing))
    if failures:
        print(f"test: FAILED in {', '.join(failures)}")
    elif known_failed:
        print(f"test: {known_failed} of the failures are known issues, so the run passes")
    print(f"{passed} passed, {failed} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
