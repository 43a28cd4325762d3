#!/usr/bin/env python3
# Mutant runner for the mutation table

import argparse
import concurrent.futures
import csv
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time

CLOSING = re.compile(r"^\s*(?:[\w.\-/]+:\s+)?(\d+) passed, (\d+) failed")
RUNTIME_ERROR = re.compile(r"^\[\d+\] %(Error|Fatal)|Verilog \$(stop|fatal)")
BUILD_ERROR = re.compile(r"^%Error|error:|Error \d+$", re.MULTILINE)
FAILED_CASE = re.compile(r"^\s*test (\w+): FAIL|^\s*(\w+) seed \d+ FAILED")
MAX_WAIVED = 2
print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def read_reasons(path, what):
    entries = {}
    if not os.path.exists(path):
        return entries
    with open(path) as handle:
        for line_no, line in enumerate(handle, 1):
            words = line.split(None, 1)
            if not words or words[0].startswith("#"):
                continue
            if len(words) < 2:
                sys.exit(f"mutants: {path}:{line_no}: {what} '{words[0]}' has no reason")
            entries[words[0]] = words[1].strip()
    return entries


def fragment_of(target):
    if target == "test-top":
        return "dv/tb/tb.mk"
    if target == "test-ref":
        return "dv/ref/ref.mk"
    unit = target[len("test-"):]
    return f"dv/unit/{unit}/{unit}.mk"


def copy_tree(root, dest, exclude):
    os.makedirs(dest, exist_ok=True)
    command = ["rsync", "-a", "--delete", "--exclude", "/.git"]
    for path in exclude:
        command += ["--exclude", "/" + path]
    subprocess.run(command + [root.rstrip("/") + "/", dest.rstrip("/") + "/"], check=True)


def run_step(tree, command, timeout, log_path, mode):
    command = ["timeout", "--kill-after=10", str(int(timeout))] + command
    start = time.monotonic()
    with open(log_path, mode) as log:
        log.write(f"mutants: {' '.join(command)}\n")
        log.flush()
        status = subprocess.run(command, cwd=tree, stdout=log, stderr=subprocess.STDOUT).returncode
    return status, time.monotonic() - start


def failed_cases(lines):
    names = set()
    for line in lines:
        match = FAILED_CASE.match(line)
        if match:
            names.add(match.group(1) or match.group(2))
    return names


def run_test(tree, test, limits, log_path, allowed=frozenset()):
    # Build the top-level model on its own first, so that its time is not taken from the test
    words = shlex.split(test)
    target, variables = words[0], words[1:]
    make = [os.environ.get("MAKE", "make"), "--no-print-directory", "-f", fragment_of(target)]
    build_time = 0.0
    mode = "w"
    if target == "test-top":
        status, build_time = run_step(tree, make + ["build-top", "BUILD=build"] + variables,
                                      limits["build"], log_path, mode)
        mode = "a"
        if status in (124, 137):
            return "build time-out", build_time, 0.0
        if status != 0:
            with open(log_path, errors="replace") as log:
                text = log.read()
            outcome = "no-build" if BUILD_ERROR.search(text) else f"error (build exit {status})"
            return outcome, build_time, 0.0

    # Run the catching test and classify the outcome
    status, test_time = run_step(tree, make + [target, "BUILD=build"] + variables,
                                 limits["test"], log_path, mode)
    with open(log_path, errors="replace") as log:
        lines = log.read().split("\n")
    if status in (124, 137):
        return "timeout", build_time, test_time
    failed_checks = sum(int(match.group(2)) for line in lines if (match := CLOSING.match(line)))
    ran = any(CLOSING.match(line) for line in lines)
    runtime_error = any(RUNTIME_ERROR.search(line) for line in lines)
    # A failure of a case listed as a known issue, which also fails unmutated, is not a kill
    cases = failed_cases(lines)
    if failed_checks and not runtime_error and cases and cases <= allowed and status != 0:
        return "survived", build_time, test_time
    if failed_checks or runtime_error:
        return "killed", build_time, test_time
    if status == 0 and ran:
        return "survived", build_time, test_time
    if not ran and BUILD_ERROR.search("\n".join(lines)):
        return "no-build", build_time, test_time
    return f"error (exit {status}, no test result)", build_time, test_time


def squeeze(text):
    return " ".join(text.split())


def locate(lines, row):
    # Find the row's old text at its drawn line or, when edits moved it, nearest to that line
    number = int(row["line"])
    wanted = squeeze(row["old"])
    codes = [squeeze(line.split("//")[0]) for line in lines]
    if number <= len(codes) and codes[number - 1] == wanted:
        return number, None
    found = [index + 1 for index, code in enumerate(codes) if code == wanted]
    if not found:
        return None, "line is gone"
    found.sort(key=lambda candidate: abs(candidate - number))
    if len(found) > 1 and abs(found[0] - number) == abs(found[1] - number):
        return None, f"old text found at lines {found[0]} and {found[1]}, equally near {number}"
    return found[0], f"line moved from {number} to {found[0]}"


def apply(tree, row):
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return None, f"line is gone, {row['file']} is missing"
    with open(path) as handle:
        lines = handle.read().split("\n")
    number, note = locate(lines, row)
    if number is None:
        return None, note
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return number, note


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--enabled", default="dv/mutants/enabled.txt")
    parser.add_argument("--waived", default="dv/mutants/waived.txt")
    parser.add_argument("--survivors", default="dv/mutants/survivors.txt")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=6)
    parser.add_argument("--timeout", type=float, default=900,
                        help="longest test run of one row, in seconds")
    parser.add_argument("--build-timeout", type=float, default=3600,
                        help="longest top-level model build of one row, in seconds")
    parser.add_argument("--ids", default="", help="run only these ids, comma separated")
    parser.add_argument("--top-model", default="",
                        help="unmutated top-level model of make test, taken when up to date")
    args = parser.parse_args()
    root = os.path.abspath(args.root)
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)

    # Read the table and its lists
    table = os.path.join(root, args.table)
    if not os.path.exists(table):
        say(f"mutants: FAILED, {args.table} is missing")
        return 1
    with open(table, newline="") as handle:
        rows = list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE,
                                   escapechar="\\"))
    enabled = read_reasons(os.path.join(root, args.enabled), "unit")
    waived = read_reasons(os.path.join(root, args.waived), "waiver")
    survivors = read_reasons(os.path.join(root, args.survivors), "survivor")
    known_issues = read_reasons(os.path.join(root, args.known), "known issue")
    if len(waived) > MAX_WAIVED:
        say(f"mutants: FAILED, {len(waived)} waived survivors, at most {MAX_WAIVED} are allowed")
        return 1
    if args.ids:
        wanted = set(args.ids.split(","))
        unknown = sorted(wanted - {row["id"] for row in rows})
        if unknown:
            say(f"mutants: FAILED, no row with id {', '.join(unknown)}")
            return 1
        rows = [row for row in rows if row["id"] in wanted]
    say(f"mutants: {len(rows)} rows in {args.table}; units enabled: "
        + (", ".join(f"{unit} ({reason})" for unit, reason in enabled.items()) or "none"))
    for row in rows:
        if row["unit"] not in enabled:
            say(f"mutants: {row['id']:>3} {row['unit']}: not run, unit not enabled")
    rows = [row for row in rows if row["unit"] in enabled]
    missing = sorted(set(enabled) - {row["unit"] for row in rows})
    if missing and not args.ids:
        say(f"mutants: FAILED, enabled units without rows: {', '.join(missing)}")
        return 1
    if not rows:
        say("mutants: no enabled mutant to run")
        return 0

    # Share one ccache between the copies and the main build. With the base folder above
    # every copy and the folder left out of the hash, a copy hits on every unchanged file.
    if shutil.which("ccache"):
        os.environ.setdefault("OBJCACHE", "ccache")
    os.environ.setdefault("CCACHE_DIR", os.path.join(root, "build", "ccache"))
    os.environ["CCACHE_BASEDIR"] = os.path.commonpath([root, build])
    os.environ["CCACHE_NOHASHDIR"] = "1"
    say(f"mutants: compiler cache {os.environ.get('OBJCACHE') or 'none'}, "
        f"{os.environ['CCACHE_DIR']}")
    exclude = ["build"]
    if build.startswith(root + os.sep):
        exclude.append(os.path.relpath(build, root).split(os.sep)[0])

    # Run every catching test once on the unmutated copy
    base = os.path.join(build, "base")
    copy_tree(root, base, exclude)
    shutil.rmtree(os.path.join(base, "build"), ignore_errors=True)
    os.makedirs(os.path.join(base, "build"))
    tests = sorted({row["test"] for row in rows})
    first_limits = {"build": args.build_timeout, "test": args.timeout}

    def run_baseline(test):
        name = re.sub(r"[^\w.-]+", "_", test)
        say(f"mutants: baseline {test} on the unmutated copy")
        # Give each top-level set its own log folder, because the sets run at once in one tree
        variant = f"{test} LOG_DIR=build/logs-{name}" if test.startswith("test-top") else test
        log_path = os.path.join(build, f"base-{name}.log")
        outcome, build_time, test_time = run_test(base, variant, first_limits, log_path,
                                                  frozenset(known_issues))
        with open(log_path, errors="replace") as log:
            expected = failed_cases(log.read().split("\n"))
        if expected:
            say(f"mutants: baseline {test} fails only known issues: {', '.join(sorted(expected))}")
        say(f"mutants: baseline {test}: {outcome}, build {build_time:.0f} s, "
            f"test {test_time:.0f} s")
        return test, name, outcome, test_time, frozenset(expected)

    # Build the top-level model once before the baselines that share it. The model of make
    # test is copied in first with its time stamp, so make builds again only when it is stale.
    if any(test.startswith("test-top") for test in tests):
        model = os.path.join(args.top_model, "Vud_tb_top") if args.top_model else ""
        if model and os.path.exists(model):
            folder = os.path.join(base, "build", os.path.basename(os.path.normpath(args.top_model)))
            os.makedirs(folder)
            subprocess.run(["rsync", "-a", model, folder + "/"], check=True)
            say(f"mutants: copied the unmutated top-level model from {args.top_model}")
        say("mutants: building the unmutated top-level model")
        log_path = os.path.join(build, "base-build-top.log")
        status, build_time = run_step(base, [os.environ.get("MAKE", "make"), "--no-print-directory",
                                             "-f", fragment_of("test-top"), "build-top",
                                             "BUILD=build"], args.build_timeout, log_path, "w")
        if status != 0:
            say(f"mutants: FAILED, the unmutated top-level model does not build, log {log_path}")
            return 1
        say(f"mutants: built the unmutated top-level model in {build_time:.0f} s")
    baseline = {}
    baseline_known = {}
    failed_baselines = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, name, outcome, test_time, expected in pool.map(run_baseline, tests):
            if outcome != "survived":
                say(f"mutants: FAILED, {test} does not pass unmutated, log {build}/base-{name}.log")
                failed_baselines.append(test)
            baseline[test] = test_time
            baseline_known[test] = expected
    if failed_baselines:
        return 1

    # Run the mutants in parallel, each in its own copy, the top-level rows first
    def run_row(row):
        tree = os.path.join(build, f"m{row['id']}")
        copy_tree(base, tree, ["build"])
        os.makedirs(os.path.join(tree, "build"), exist_ok=True)
        number, note = apply(tree, row)
        if note:
            say(f"mutants: {row['id']:>3} {row['file']}: {note}")
        if number is None:
            shutil.rmtree(tree, ignore_errors=True)
            return row, "line-gone" if "gone" in note else "line-ambiguous", note, 0.0, 0.0
        # A unit fragment builds inside its test target, so its row gets the whole time-out
        test_limit = args.timeout
        if row["test"].startswith("test-top"):
            test_limit = min(args.timeout, max(600.0, 4.0 * baseline[row["test"]]))
        limits = {"build": args.build_timeout, "test": test_limit}
        outcome, build_time, test_time = run_test(tree, row["test"], limits,
                                                  os.path.join(build, f"m{row['id']}.log"),
                                                  baseline_known[row["test"]])
        if outcome in ("killed", "survived"):
            shutil.rmtree(tree, ignore_errors=True)
        return row, outcome, note, build_time, test_time

    order = sorted(rows, key=lambda row: not row["test"].startswith("test-top"))
    results = []
    start = time.monotonic()
    say(f"mutants: running {len(rows)} mutants, {args.jobs} at a time")
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, note, build_time, test_time in pool.map(run_row, order):
            results.append((row, outcome, note, build_time + test_time))
            say(f"mutants: {row['id']:>3} {row['unit']:8} {row['file']}:{row['line']} "
                f"{row['test']}: {outcome} (build {build_time:.0f} s, test {test_time:.0f} s)")
    results.sort(key=lambda result: int(result[0]["id"]))

    # Summarize
    passed = 0
    failed = 0
    known = 0
    with open(os.path.join(build, "results.tsv"), "w") as handle:
        for row, outcome, note, elapsed in results:
            handle.write(f"{row['id']}\t{row['unit']}\t{outcome}\t{elapsed:.0f}\n")
            if outcome == "killed":
                passed += 1
                if row["id"] in survivors:
                    say(f"mutants: {row['id']} is now killed; remove it from {args.survivors}")
            elif outcome == "survived" and row["id"] in waived:
                passed += 1
                say(f"mutants: {row['id']} survives, waived: {waived[row['id']]}")
            elif outcome == "survived" and row["id"] in survivors:
                known += 1
                say(f"mutants: {row['id']} survives, known issue: {survivors[row['id']]}")
            else:
                failed += 1
                advice = {
                    "survived": "needs a new test, or a proof of equivalence and a waiver",
                    "timeout": "a time-out is not a kill",
                    "no-build": "does not build, so its row leaves the table",
                    "line-gone": "its row leaves the table only by an edit of the table",
                    "build time-out": "a build that runs out of time is not a kill",
                }.get(outcome, "see its log")
                if outcome == "line-ambiguous":
                    advice = f"{note}, so the row needs its line number corrected"
                elif outcome == "line-gone":
                    advice = f"{note}, {advice}"
                log = "" if outcome.startswith("line-") else f"; log {build}/m{row['id']}.log"
                say(f"mutants: {row['id']} {outcome}: {advice}{log}")
    say(f"mutants: {len(results)} run in {time.monotonic() - start:.0f} s")
    if known:
        say(f"mutants: {known} known survivors are listed as known issues and do not fail the run")
    say(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
