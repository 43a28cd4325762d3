#!/usr/bin/env python3
"""Check the OpenROAD flow reports of the layout-size units."""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"

# Lines of the report that syn/pnr_report.tcl writes
SLACK = re.compile(
    r"^(WC|BC) (setup|hold) worst slack (-?[0-9.]+(?:e[+-]?[0-9]+)?) ps tns (-?[0-9.]+) ps$"
)
NETS = re.compile(r"^nets routed ([0-9]+) unrouted ([0-9]+)$")
CELLS = re.compile(r"^cells ([0-9]+) area ([0-9.]+) um2$")
MACROS = re.compile(r"^macros ([0-9]+) area ([0-9.]+) um2$")
CORE = re.compile(r"^core area ([0-9.]+) um2 utilization ([0-9.]+) %$")

# Step logs end with the run time and peak memory of the step
STEP = re.compile(
    r"Elapsed time: ([0-9:.]+)\[h:\]min:sec\. .*Peak memory: ([0-9]+)KB"
)


class Check:
    def __init__(self):
        self.failed = False
        self.unit = ""

    def fail(self, message):
        print(f"pnr_check: {self.unit} FAILED {message}")
        self.failed = True

    def figure(self, name, value, unit="", negative_fails=True):
        print(f"pnr_check: {self.unit} {name} {value}{unit}")
        if negative_fails and value < 0:
            self.fail(f"{name} is negative")


def read_text(check, path):
    if not path.is_file():
        check.fail(f"missing report {path}")
        return None
    return path.read_text()


def parse_pnr_report(check, path):
    text = read_text(check, path)
    if text is None:
        return
    slacks = {}
    seen = set()
    for line in text.splitlines():
        if not line.strip():
            continue
        if match := SLACK.match(line):
            corner, kind = match.group(1), match.group(2)
            slack, tns = float(match.group(3)), float(match.group(4))
            slacks[(corner, kind)] = (slack, tns)
            check.figure(f"{corner} {kind} worst slack", slack, " ps")
            check.figure(f"{corner} {kind} TNS", tns, " ps")
        elif match := NETS.match(line):
            seen.add("nets")
            routed, unrouted = int(match.group(1)), int(match.group(2))
            check.figure("routed nets", routed, negative_fails=False)
            check.figure("unrouted nets", unrouted)
            if unrouted:
                check.fail(f"{unrouted} nets are not routed")
        elif match := CELLS.match(line):
            seen.add("cells")
            check.figure("cells", int(match.group(1)))
            check.figure("cell area", float(match.group(2)), " um2")
        elif match := MACROS.match(line):
            seen.add("macros")
            check.figure("macros", int(match.group(1)))
            check.figure("macro area", float(match.group(2)), " um2")
        elif match := CORE.match(line):
            seen.add("core")
            check.figure("core area", float(match.group(1)), " um2")
            check.figure("utilization", float(match.group(2)), " %")
        else:
            check.fail(f"unparsed line in {path}: {line}")
    for corner in ("WC", "BC"):
        for kind in ("setup", "hold"):
            if (corner, kind) not in slacks:
                check.fail(f"no {corner} {kind} slack in {path}")
    for section in ("nets", "cells", "macros", "core"):
        if section not in seen:
            check.fail(f"no {section} line in {path}")


def parse_drc(check, metrics_path, report_path):
    text = read_text(check, metrics_path)
    if text is None:
        return
    try:
        metrics = json.loads(text)
    except json.JSONDecodeError as error:
        check.fail(f"unparsed metrics {metrics_path}: {error}")
        return
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        check.fail(f"no {key} in {metrics_path}")
        return
    errors = int(metrics[key])
    check.figure("route DRC violations", errors)
    if errors:
        check.fail(f"{errors} router DRC violations, listed in {report_path}")
    report = read_text(check, report_path)
    if report is not None:
        listed = len(re.findall(r"^violation type:", report, re.MULTILINE))
        if listed != errors:
            check.fail(f"{report_path} lists {listed} violations, the metrics {errors}")


def parse_steps(check, log_dir, time_path):
    logs = sorted(log_dir.glob("[1-6]_*.log"))
    if not logs:
        check.fail(f"no step logs in {log_dir}")
        return
    peak = 0
    for log in logs:
        matches = STEP.findall(log.read_text(errors="replace"))
        if not matches:
            check.fail(f"no run time in {log}")
            continue
        for _, memory in matches:
            peak = max(peak, int(memory))
    check.figure("peak step memory", round(peak / 1024 / 1024, 2), " GiB")
    text = read_text(check, time_path)
    if text is None:
        return
    match = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([0-9:.]+)", text)
    if not match:
        check.fail(f"no wall clock time in {time_path}")
        return
    seconds = 0.0
    for part in match.group(1).split(":"):
        seconds = seconds * 60 + float(part)
    check.figure("flow run time", round(seconds / 60, 1), " min")


def check_unit(check, work, unit):
    check.unit = unit
    status = work / f"{unit}.status"
    if not status.is_file() or status.read_text().strip() != "pass":
        check.fail(f"the flow did not finish, see {work / (unit + '.log')}")
    tail = Path(PLATFORM, f"{unit}_layout", VARIANT)
    reports = work / "reports" / tail
    logs = work / "logs" / tail
    print(f"pnr_check: {unit} reading {reports}")
    parse_pnr_report(check, reports / "ud_pnr.rpt")
    parse_drc(check, logs / "5_2_route.json", reports / "5_route_drc.rpt")
    parse_steps(check, logs, work / f"{unit}.time")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", type=Path, help="folder the flow ran in")
    parser.add_argument("units", nargs="+", help="units laid out")
    args = parser.parse_args()
    check = Check()
    failed = []
    for unit in args.units:
        before = check.failed
        check.failed = False
        check_unit(check, args.work, unit)
        if check.failed:
            failed.append(unit)
        check.failed = check.failed or before

    check.unit = ""
    if failed:
        print(f"pnr_check: FAILED for {' '.join(failed)}")
        return 1
    print(f"pnr_check: passed for {' '.join(args.units)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
