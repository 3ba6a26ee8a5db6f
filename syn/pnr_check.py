#!/usr/bin/env python3
"""Pass or fail one routed unit from the flow's own reports, logs and metrics."""

import json
import pathlib
import re
import sys


def fail(problems, text):
    problems.append(text)


def read(path, problems):
    if not path.is_file() or path.stat().st_size == 0:
        fail(problems, f"missing report: {path}")
        return None
    return path.read_text(errors="replace")


def section(report, title):
    # The flow writes each report under a title line between two rules.
    match = re.search(r"^finish " + re.escape(title) + r"\n-+\n(.*?)(?=\n=+\n|\Z)", report,
                      re.S | re.M)
    return match.group(1) if match else None


def worst_path(report, title, problems):
    body = section(report, title)
    if body is None:
        fail(problems, f"missing report section: finish {title}")
        return None
    # One path is shown per path group (the clock, and recovery or removal once the reset
    # is timed), so the worst is the least slack of them all.
    paths = re.findall(r"^Corner: (\S+)$.*?^\s*(-?[0-9.]+)\s+slack \((?:MET|VIOLATED)\)", body,
                       re.M | re.S)
    if not paths:
        fail(problems, f"no worst path in section: finish {title}")
        return None
    return min((float(slack), corner) for corner, slack in paths)


def count(report, title, label, problems):
    body = section(report, title)
    match = re.search(r"^" + label + r" (\d+)\s*$", body or "", re.M)
    if not match:
        fail(problems, f"missing report section: finish {title}")
        return None
    return int(match.group(1))


def main():
    work, unit, variant = sys.argv[1:4]
    reports = pathlib.Path(work, "reports", "asap7", unit, variant)
    logs = pathlib.Path(work, "logs", "asap7", unit, variant)
    problems = []

    # ROUTING
    route_log = read(logs / "5_2_route.log", problems) or ""
    drc_counts = re.findall(r"Number of violations = (\d+)", route_log)
    if not drc_counts:
        fail(problems, "no violation count in the detailed router's log")
        drc = None
    else:
        drc = int(drc_counts[-1])
    drc_report = reports / "5_route_drc.rpt"
    if not drc_report.is_file():
        fail(problems, f"missing report: {drc_report}")
    elif drc_report.read_text(errors="replace").count("violation type") != (drc or 0):
        fail(problems, "router DRC report and router log disagree")
    if "unrouted" in route_log.lower():
        fail(problems, "the router left unrouted nets")

    # TIMING
    report = read(reports / "6_finish.rpt", problems) or ""
    setup = worst_path(report, "report_checks -path_delay max", problems)
    hold = worst_path(report, "report_checks -path_delay min", problems)
    setup_count = count(report, "setup_violation_count", "setup violation count", problems)
    hold_count = count(report, "hold_violation_count", "hold violation count", problems)

    # SIZE
    metrics = {}
    metrics_file = logs / "6_report.json"
    if read(metrics_file, problems) is not None:
        metrics = json.loads(metrics_file.read_text())
    keys = {
        "cells": "finish__design__instance__count__stdcell",
        "area": "finish__design__instance__area",
        "macros": "finish__design__instance__count__macros",
        "util": "finish__design__instance__utilization",
    }
    size = {}
    for name, key in keys.items():
        if key not in metrics:
            fail(problems, f"missing metric: {key}")
        size[name] = metrics.get(key)

    # RUN TIME AND MEMORY
    elapsed = 0.0
    peak = 0
    for log in sorted(logs.glob("*.log")):
        for clock, memory in re.findall(
                r"Elapsed time: ([0-9:.]+)\[h:\]min:sec\..*?Peak memory: (\d+)KB",
                log.read_text(errors="replace")):
            seconds = 0.0
            for part in clock.split(":"):
                seconds = seconds * 60 + float(part)
            elapsed += seconds
            peak = max(peak, int(memory))

    # VERDICT
    if setup and setup[0] < 0:
        fail(problems, f"negative setup slack {setup[0]} ps at {setup[1]}")
    if hold and hold[0] < 0:
        fail(problems, f"negative hold slack {hold[0]} ps at {hold[1]}")
    if setup_count:
        fail(problems, f"{setup_count} setup violations")
    if hold_count:
        fail(problems, f"{hold_count} hold violations")
    if drc:
        fail(problems, f"{drc} router DRC violations")

    def show(value, unit_text=""):
        return "missing" if value is None else f"{value}{unit_text}"

    # The finish report holds only the worst path over both corners. Its figure is the
    # corner's own when the path lies there, and otherwise a lower bound for it.
    def at_corner(worst, corner):
        if worst is None:
            return "missing"
        if worst[1] == corner:
            return f"{worst[0]} ps"
        return f"at least {worst[0]} ps (the worst path is at {worst[1]})"

    print(f"unit {unit}, {variant}")
    print(f"cells {show(size['cells'])}, area {show(size['area'])} um2, "
          f"macros {show(size['macros'])}, utilization {show(size['util'])}")
    print(f"worst setup slack at WC {at_corner(setup, 'WC')}, "
          f"worst hold slack at BC {at_corner(hold, 'BC')}")
    print(f"router DRC violations {show(drc)}")
    print(f"flow steps {elapsed / 60:.1f} min, peak memory {peak / 1e6:.2f} GB")
    for problem in problems:
        print(f"FAIL: {problem}")
    print("pnr check: " + ("FAILED" if problems else "passed"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
