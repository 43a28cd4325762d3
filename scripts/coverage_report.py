#!/usr/bin/env python3
"""Merge the tests' coverage data, judge RTL line and branch coverage and count the cover points."""
import argparse
import glob
import os
import re
import subprocess
import sys


class CoverageError(Exception):
    pass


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
                raise CoverageError(f"{path}:{number} needs file:first-last and a reason")
            excluded.setdefault(match.group(1), []).append((int(match.group(2)), int(match.group(3))))
    return excluded


def read_waivers(path, covers):
    waivers = {}
    if not os.path.exists(path):
        return waivers
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 1)
            if len(words) < 2:
                raise CoverageError(f"{path}:{number} needs a cover name and a reason")
            if words[0] not in covers:
                raise CoverageError(f"{path}:{number} waives {words[0]}, which no bind file declares")
            if words[0] in waivers:
                raise CoverageError(f"{path}:{number} waives {words[0]} a second time")
            waivers[words[0]] = words[1]
    return waivers


def read_plan(path):
    """Return the cover points listed in the test plan's Cover points section, in order."""
    if not os.path.exists(path):
        raise CoverageError(f"test plan {path} is missing")
    with open(path) as handle:
        lines = handle.read().splitlines()
    points = []
    section = False
    table = False
    for number, line in enumerate(lines):
        underline = number + 1 < len(lines) and re.fullmatch(r"-{3,}", lines[number + 1])
        if underline:
            section = line.strip() == "Cover points"
            table = False
            continue
        if not section:
            continue

        # Take the rows of the table headed "Cover point" only
        if line.strip().startswith(".. list-table::"):
            table = False
        elif re.fullmatch(r"\s*\* - Cover point", line):
            table = True
        match = re.fullmatch(r"\s*\* - ``(cp_\w+)``", line)
        if table and match:
            points.append(match.group(1))
    if not points:
        raise CoverageError(f"{path} has no Cover points section with cp_ names")
    return points


def read_covers(folder):
    """Return every labelled cover property of the bind files, in the order of their file list."""
    listing = os.path.join(folder, "cover.f")
    if not os.path.exists(listing):
        raise CoverageError(f"file list {listing} is missing")
    with open(listing) as handle:
        files = [line.strip() for line in handle if line.strip() and not line.startswith("//")]
    found = sorted(glob.glob(os.path.join(folder, "*.sv")))
    unlisted = set(os.path.normpath(path) for path in found) - set(os.path.normpath(path) for path in files)
    if unlisted:
        raise CoverageError(f"{listing} leaves out {', '.join(sorted(unlisted))}")
    if not files:
        raise CoverageError(f"no bind files in {listing}")
    covers = []
    for path in files:
        if not os.path.exists(path):
            raise CoverageError(f"{listing} names {path}, which is missing")
        with open(path) as handle:
            text = handle.read()
        for name in re.findall(r"\b(cp_\w+)\s*:\s*cover\s+property\b", text):
            if name in covers:
                raise CoverageError(f"cover {name} is declared twice")
            covers.append(name)
    if not covers:
        raise CoverageError(f"no cover property in {folder}")
    return covers


def point_of(name, points):
    matches = [point for point in points if name == point or name.startswith(point + "_")]
    return max(matches, key=len) if matches else None


def read_user_points(path):
    """Sum the hits of every user cover point in a Verilator coverage data file, by name."""
    hits = {}
    with open(path, encoding="latin-1") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                raise CoverageError(f"{path}:{number} cannot be parsed")
            keys = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                key, separator, value = item.partition("\x02")
                if not separator:
                    raise CoverageError(f"{path}:{number} has a key without a value")
                keys[key] = value
            if "page" not in keys or "o" not in keys:
                raise CoverageError(f"{path}:{number} has no page or name")
            if keys.get("t") == "user" or keys["page"].startswith("v_user/"):
                name = keys["o"]
                hits[name] = hits.get(name, 0) + int(match.group(2))
    return hits


def read_info(path, root):
    """Read lines and branches of the files under rtl/ from an lcov file."""
    files = {}
    current = None
    known = ("TN:", "SF:", "DA:", "BRDA:", "BRF:", "BRH:", "LF:", "LH:", "FN:", "FNDA:", "FNF:", "FNH:")
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line == "end_of_record":
                continue
            if not line.startswith(known):
                raise CoverageError(f"{path}:{number} cannot be parsed")
            try:
                if line.startswith("SF:"):
                    relative = os.path.relpath(line[3:], root)
                    current = files.setdefault(relative, {"lines": {}, "branches": {}}) \
                        if relative.startswith("rtl" + os.sep) else None
                elif current is None:
                    continue
                elif line.startswith("DA:"):
                    line_number, count = line[3:].split(",")[:2]
                    line_number = int(line_number)
                    current["lines"][line_number] = max(current["lines"].get(line_number, 0), int(count))
                elif line.startswith("BRDA:"):
                    line_number, block, branch, count = line[5:].split(",")
                    key = (int(line_number), block, branch)
                    hits = 0 if count == "-" else int(count)
                    current["branches"][key] = max(current["branches"].get(key, 0), hits)
            except ValueError:
                raise CoverageError(f"{path}:{number} cannot be parsed") from None
    return files


def judge_lines(files, excluded, report, target):
    def kept(path, number):
        return not any(first <= number <= last for first, last in excluded.get(path, []))

    total = {"lines": [0, 0], "branches": [0, 0]}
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
        verdict = "met" if count and percent >= target else "MISSED"
        failed |= verdict != "met"
        say(f"coverage: {kind} {hit}/{count} = {percent:.1f}% against {target:.0f}%, {verdict}")
    say(f"coverage: lines and branches never hit are listed in {report}")
    return failed


def judge_covers(hits, covers, points, waivers):
    failed = False

    # Tie every cover to the test plan and the data
    for name in covers:
        if point_of(name, points) is None:
            say(f"coverage: FAILED, cover {name} belongs to no cover point of the test plan")
            failed = True
    for point in points:
        if not any(point_of(name, points) == point for name in covers):
            say(f"coverage: FAILED, cover point {point} has no cover property")
            failed = True
        if not any(point_of(name, points) == point for name in hits):
            say(f"coverage: FAILED, cover point {point} has no point in the coverage data")
            failed = True
    for name in sorted(set(hits) - set(covers)):
        say(f"coverage: FAILED, the data holds cover {name}, which no bind file declares")
        failed = True

    # Print every cover with its count
    missed = 0
    waived = 0
    for point in points:
        for name in [name for name in covers if point_of(name, points) == point]:
            if name not in hits:
                say(f"  {name:40s} missing from the data")
                failed = True
                continue
            count = hits[name]
            if count and name in waivers:
                say(f"  {name:40s} {count:8d}  hit, but waived: remove the waiver")
            elif count:
                say(f"  {name:40s} {count:8d}")
            elif name in waivers:
                say(f"  {name:40s} {count:8d}  waived: {waivers[name]}")
                waived += 1
            else:
                say(f"  {name:40s} {count:8d}  NOT HIT")
                missed += 1
    hit = sum(1 for name in covers if hits.get(name, 0))
    say(f"coverage: covers {hit}/{len(covers)} hit, {waived} waived, {missed} not hit")
    return failed or missed > 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--logs", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--waivers", default="dv/coverage/waivers.txt")
    parser.add_argument("--plan", default="doc/verification.rst")
    parser.add_argument("--covers", default="dv/cover")
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()
    root = os.getcwd()

    try:
        # Read what the run must show
        points = read_plan(args.plan)
        covers = read_covers(args.covers)
        waivers = read_waivers(args.waivers, covers)
        excluded = read_exclusions(args.exclusions)
        say(f"coverage: {len(points)} cover points in the test plan, {len(covers)} covers, "
            f"{len(waivers)} waived")

        # Merge every test's data
        data = sorted(glob.glob(os.path.join(args.logs, "*.dat")))
        if not data:
            raise CoverageError(f"no coverage data in {args.logs}")
        os.makedirs(args.out, exist_ok=True)
        merged = os.path.join(args.out, "merged.dat")
        info = os.path.join(args.out, "merged.info")
        for path in (merged, info):
            if os.path.exists(path):
                os.remove(path)
        for command in (["verilator_coverage", "-write", merged] + data,
                        ["verilator_coverage", "-write-info", info, merged]):
            try:
                result = subprocess.run(command, capture_output=True, text=True)
            except OSError as error:
                raise CoverageError(f"cannot run verilator_coverage: {error}") from None
            if result.returncode != 0:
                say(result.stdout + result.stderr)
                raise CoverageError(f"{' '.join(command[:3])} ended with {result.returncode}")
        say(f"coverage: merged {len(data)} data files into {merged}")

        # Lines and branches of the RTL
        files = read_info(info, root)
        if not files:
            raise CoverageError("the data holds no RTL file")
        failed = judge_lines(files, excluded, os.path.join(args.out, "uncovered.txt"), args.target)

        # Cover properties, each test's file read as well, so that an unreadable line fails
        hits = read_user_points(merged)
        summed = {}
        for path in data:
            for name, count in read_user_points(path).items():
                summed[name] = summed.get(name, 0) + count
        if summed != hits:
            raise CoverageError(f"the cover counts of {merged} differ from the sum of the tests' files")
        failed |= judge_covers(hits, covers, points, waivers)
    except CoverageError as error:
        say(f"coverage: FAILED, {error}")
        return 1

    say("coverage: FAILED" if failed else "coverage: passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
