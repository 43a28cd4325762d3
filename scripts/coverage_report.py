#!/usr/bin/env python3
"""Merge the tests' coverage data and judge the RTL's line and branch coverage."""
import argparse
import glob
import os
import re
import subprocess
import sys


def say(text):
    print(text, flush=True)


def read_exclusions(path):
    excluded = {}
    if not os.path.exists(path):
        return excluded
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 1)
            match = re.fullmatch(r"(.+):(\d+)-(\d+)", words[0])
            if len(words) < 2 or not match:
                raise SystemExit(f"coverage: FAILED, {path}:{number} needs file:first-last and a reason")
            excluded.setdefault(match.group(1), []).append((int(match.group(2)), int(match.group(3))))
    return excluded


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--logs", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()
    root = os.getcwd()

    # Merge every test's data into one lcov file
    data = sorted(glob.glob(os.path.join(args.logs, "*.dat")))
    if not data:
        say(f"coverage: FAILED, no coverage data in {args.logs}")
        return 1
    os.makedirs(args.out, exist_ok=True)
    info = os.path.join(args.out, "merged.info")
    subprocess.run(["verilator_coverage", "-write-info", info] + data, check=True)
    say(f"coverage: merged {len(data)} data files")

    # Count lines and branches of shipped RTL, leaving out the excluded ranges
    excluded = read_exclusions(args.exclusions)
    files = {}
    current = None
    with open(info) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("SF:"):
                path = os.path.relpath(line[3:], root)
                current = files.setdefault(path, {"lines": {}, "branches": {}}) \
                    if path.startswith("rtl" + os.sep) else None
            elif current is None:
                continue
            elif line.startswith("DA:"):
                number, count = line[3:].split(",")[:2]
                number = int(number)
                current["lines"][number] = max(current["lines"].get(number, 0), int(count))
            elif line.startswith("BRDA:"):
                number, block, branch, count = line[5:].split(",")
                key = (int(number), block, branch)
                hits = 0 if count == "-" else int(count)
                current["branches"][key] = max(current["branches"].get(key, 0), hits)
    if not files:
        say("coverage: FAILED, the data holds no RTL file")
        return 1

    def kept(path, number):
        return not any(first <= number <= last for first, last in excluded.get(path, []))

    total = {"lines": [0, 0], "branches": [0, 0]}
    report = os.path.join(args.out, "uncovered.txt")
    with open(report, "w") as out:
        for path in sorted(files):
            for kind in ("lines", "branches"):
                for key, hits in sorted(files[path][kind].items()):
                    number = key if kind == "lines" else key[0]
                    if not kept(path, number):
                        continue
                    total[kind][1] += 1
                    if hits:
                        total[kind][0] += 1
                    else:
                        out.write(f"{path}:{number} {'line' if kind == 'lines' else 'branch'} never hit\n")

    failed = False
    for kind in ("lines", "branches"):
        hit, count = total[kind]
        percent = 100.0 * hit / count if count else 0.0
        verdict = "met" if percent >= args.target else "MISSED"
        failed |= percent < args.target
        say(f"coverage: {kind} {hit}/{count} = {percent:.1f}% against {args.target:.0f}%, {verdict}")
    say(f"coverage: points never hit are listed in {report}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
