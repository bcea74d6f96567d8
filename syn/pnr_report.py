#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

SLACK = r"(?:(-?\d+\.\d) (\S+) (\S+)|none)"
LINE_PATTERNS = {
    "unit": re.compile(r"^unit (\S+)$"),
    "cells": re.compile(r"^cells (\d+)$"),
    "physical": re.compile(r"^physical (\d+)$"),
    "area": re.compile(r"^area (-?\d+\.\d)$"),
    "nets": re.compile(r"^nets (\d+)$"),
    "unrouted": re.compile(r"^unrouted (\d+)$"),
}
CHECKS = [
    f"{check} {corner}"
    for corner in ("WC", "BC")
    for check in ("setup", "hold", "recovery", "removal")
]
for check in CHECKS:
    LINE_PATTERNS[check] = re.compile("^" + check + " " + SLACK + "$")
LINE_PATTERNS["end"] = re.compile(r"^end$")

# Sections of timing.rpt and the path groups each timing section must hold
REPORT_SECTIONS = [f"SECTION {corner} {min_max}" for corner in ("WC", "BC") for min_max in ("max", "min")]
REPORT_GROUPS = ["Path Group: core_clock", "Path Group: asynchronous"]
DRC_METRIC = "detailedroute__route__drc_errors"


def parse_summary(path, unit):
    """Returns the fields of one summary file, or a list of problems."""
    if not path.is_file():
        return None, [f"{unit}: no layout summary ({path})"]
    fields = {}
    problems = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for key, pattern in LINE_PATTERNS.items():
            match = pattern.match(line)
            if match:
                break
        else:
            problems.append(f"{unit}: unparsed line {number}: {line!r}")
            continue
        if key in fields:
            problems.append(f"{unit}: line {number} repeats {key}")
        fields[key] = match.groups()
    for key in LINE_PATTERNS:
        if key not in fields:
            problems.append(f"{unit}: missing {key} line")
    if problems:
        return None, problems
    if fields["unit"][0] != unit:
        return None, [f"{unit}: summary is for {fields['unit'][0]}"]
    for check in CHECKS:
        if fields[check][0] is None:
            problems.append(f"{unit}: no timed path for {check}")
    return fields, problems


def check_timing_report(path, unit):
    """Problems with the full timing report: missing file, section or path group."""
    if not path.is_file():
        return [f"{unit}: no timing report ({path})"]
    text = path.read_text()
    problems = []
    marks = REPORT_SECTIONS + ["SECTION design rules"]
    for title in marks:
        if f"\n{title}\n" not in text:
            problems.append(f"{unit}: timing report has no section {title!r}")
    if problems:
        return problems
    for number, title in enumerate(REPORT_SECTIONS):
        body = text.split(f"\n{title}\n", 1)[1].split(f"\n{marks[number + 1]}\n", 1)[0]
        for group in REPORT_GROUPS:
            if group not in body:
                problems.append(f"{unit}: section {title!r} has no {group!r}")
    return problems


def route_drc_count(log_dir, unit):
    """Router DRC violations left after the last detailed routing pass."""
    path = log_dir / "5_2_route.json"
    if not path.is_file():
        return None, f"{unit}: no detailed routing metrics ({path})"
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        return None, f"{unit}: unreadable routing metrics ({error})"
    if DRC_METRIC not in metrics:
        return None, f"{unit}: routing metrics have no {DRC_METRIC}"
    return int(metrics[DRC_METRIC]), None


def main():
    parser = argparse.ArgumentParser(description="Collects the per-unit layout summaries")
    parser.add_argument("--dir", required=True, help="build/pnr")
    parser.add_argument("--out", default="report.txt", help="file name under --dir")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    base = Path(args.dir)
    problems = []
    failing = []
    rows = []
    paths = []
    for unit in args.units:
        fields, unit_problems = parse_summary(base / unit / "summary.txt", unit)
        unit_problems += check_timing_report(base / unit / "timing.rpt", unit)
        drc, drc_problem = route_drc_count(base / "orfs" / "logs" / "asap7" / "gfl" / unit, unit)
        if drc_problem:
            unit_problems.append(drc_problem)
        if unit_problems:
            problems.extend(unit_problems)
            continue
        unrouted = int(fields["unrouted"][0])
        slacks = [float(fields[check][0]) for check in CHECKS]
        reasons = []
        if unrouted:
            reasons.append(f"{unrouted} unrouted nets")
        if drc:
            reasons.append(f"{drc} DRC violations")
        for check, slack in zip(CHECKS, slacks):
            if slack < 0:
                reasons.append(f"negative {check} slack")
        if reasons:
            failing.append(f"{unit} ({', '.join(reasons)})")
        rows.append((unit, int(fields["cells"][0]), float(fields["area"][0]), unrouted, drc, slacks))
        for check in CHECKS:
            slack, start, end = fields[check]
            paths.append(f"{unit:<15} {check:<12} {float(slack):>8.1f}  {start} -> {end}")

    header = f"{'unit':<15} {'cells':>7} {'area um2':>9} {'unrouted':>8} {'DRC':>5} " + " ".join(
        f"{check:>12}" for check in CHECKS
    )
    table = [
        "Layout at 360 MHz (2778 ps), ASAP7, after detailed routing, RCX parasitics",
        "",
        header,
        "-" * len(header),
    ]
    for unit, cells, area, unrouted, drc, slacks in rows:
        table.append(
            f"{unit:<15} {cells:>7} {area:>9.1f} {unrouted:>8} {drc:>5} "
            + " ".join(f"{slack:>12.1f}" for slack in slacks)
        )
    table.append("")
    table.append("Worst path of each check (slack ps)")
    table.extend(paths)
    table.append("")
    for problem in problems:
        table.append(f"FAILED: {problem}")
    for unit in failing:
        table.append(f"Not clean: {unit}")
    if not problems and not failing:
        table.append("Every unit is routed without DRC violations and meets setup, hold, recovery and removal at WC and BC")

    text = "\n".join(table) + "\n"
    (base / args.out).write_text(text)
    sys.stdout.write(text)
    return 1 if problems or failing else 0


if __name__ == "__main__":
    sys.exit(main())
