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


def run_test(tree, test, timeout, log_path):
    # Run the catching test in a tree and classify the outcome
    words = shlex.split(test)
    target, variables = words[0], words[1:]
    command = ["timeout", "--kill-after=10", str(int(timeout)), os.environ.get("MAKE", "make"),
               "--no-print-directory", "-f", fragment_of(target), target, "BUILD=build"] + variables
    start = time.monotonic()
    with open(log_path, "w") as log:
        status = subprocess.run(command, cwd=tree, stdout=log, stderr=subprocess.STDOUT).returncode
    elapsed = time.monotonic() - start
    with open(log_path, errors="replace") as log:
        text = log.read()

    if status in (124, 137):
        return "timeout", elapsed
    failed_checks = sum(int(match.group(2)) for line in text.split("\n")
                        if (match := CLOSING.match(line)))
    ran = any(CLOSING.match(line) for line in text.split("\n"))
    runtime_error = any(RUNTIME_ERROR.search(line) for line in text.split("\n"))
    if failed_checks or runtime_error:
        return "killed", elapsed
    if status == 0 and ran:
        return "survived", elapsed
    if not ran and BUILD_ERROR.search(text):
        return "no-build", elapsed
    return f"error (exit {status}, no test result)", elapsed


def apply(tree, row):
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return False
    with open(path) as handle:
        lines = handle.read().split("\n")
    # Take the drawn line, or the one line that still holds its text when edits above moved it
    number = int(row["line"])
    codes = [line.split("//")[0].strip() for line in lines]
    if number > len(lines) or codes[number - 1] != row["old"]:
        found = [index + 1 for index, code in enumerate(codes) if code == row["old"]]
        if len(found) != 1:
            return False
        number = found[0]
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--enabled", default="dv/mutants/enabled.txt")
    parser.add_argument("--waived", default="dv/mutants/waived.txt")
    parser.add_argument("--survivors", default="dv/mutants/survivors.txt")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=6)
    parser.add_argument("--timeout", type=float, default=900)
    parser.add_argument("--ids", default="", help="run only these ids, comma separated")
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
    if len(waived) > MAX_WAIVED:
        say(f"mutants: FAILED, {len(waived)} waived survivors, at most {MAX_WAIVED} are allowed")
        return 1
    if args.ids:
        wanted = set(args.ids.split(","))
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

    # Keep the ccache shared between copies
    if shutil.which("ccache"):
        os.environ.setdefault("OBJCACHE", "ccache")
    os.environ["CCACHE_DIR"] = os.environ.get("CCACHE_DIR", os.path.join(build, "ccache"))
    os.environ["CCACHE_BASEDIR"] = build
    os.environ["CCACHE_NOHASHDIR"] = "1"
    exclude = ["build"]
    if build.startswith(root + os.sep):
        exclude.append(os.path.relpath(build, root).split(os.sep)[0])

    # Run every catching test once on the unmutated copy
    base = os.path.join(build, "base")
    # Start the baseline from an empty build folder, so that its time is a
    # fair reference for the time-out of each mutant
    copy_tree(root, base, exclude)
    shutil.rmtree(os.path.join(base, "build"), ignore_errors=True)
    os.makedirs(os.path.join(base, "build"))
    baseline = {}
    for test in sorted({row["test"] for row in rows}):
        say(f"mutants: baseline {test} on the unmutated copy")
        name = re.sub(r"[^\w.-]+", "_", test)
        outcome, elapsed = run_test(base, test, args.timeout, os.path.join(build, f"base-{name}.log"))
        say(f"mutants: baseline {test}: {outcome} in {elapsed:.0f} s")
        if outcome != "survived":
            say(f"mutants: FAILED, {test} does not pass unmutated, log {build}/base-{name}.log")
            return 1
        baseline[test] = elapsed

    # Run the mutants in parallel, each in its own copy
    def run_row(row):
        tree = os.path.join(build, f"m{row['id']}")
        copy_tree(base, tree, ["build"])
        os.makedirs(os.path.join(tree, "build"), exist_ok=True)
        if not apply(tree, row):
            shutil.rmtree(tree, ignore_errors=True)
            return row, "line-gone", 0.0
        limit = min(args.timeout, max(600.0, 4.0 * baseline[row["test"]]))
        outcome, elapsed = run_test(tree, row["test"], limit, os.path.join(build, f"m{row['id']}.log"))
        if outcome in ("killed", "survived"):
            shutil.rmtree(tree, ignore_errors=True)
        return row, outcome, elapsed

    results = []
    start = time.monotonic()
    say(f"mutants: running {len(rows)} mutants, {args.jobs} at a time")
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, elapsed in pool.map(run_row, rows):
            results.append((row, outcome, elapsed))
            say(f"mutants: {row['id']:>3} {row['unit']:8} {row['file']}:{row['line']} "
                f"{row['test']}: {outcome} ({elapsed:.0f} s)")

    # Summarize
    passed = 0
    failed = 0
    known = 0
    with open(os.path.join(build, "results.tsv"), "w") as handle:
        for row, outcome, elapsed in results:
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
                    "line-gone": "its line is gone, so its row leaves the table",
                }.get(outcome, "see its log")
                log = "" if outcome == "line-gone" else f"; log {build}/m{row['id']}.log"
                say(f"mutants: {row['id']} {outcome}: {advice}{log}")
    say(f"mutants: {len(results)} run in {time.monotonic() - start:.0f} s")
    if known:
        say(f"mutants: {known} known survivors are listed as known issues and do not fail the run")
    say(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
