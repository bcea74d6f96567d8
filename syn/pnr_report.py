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
    "setup WC": re.compile(r"^setup WC " + SLACK + "$"),
    "hold WC": re.compile(r"^hold WC " + SLACK + "$"),
    "setup BC": re.compile(r"^setup BC " + SLACK + "$"),
    "hold BC": re.compile(r"^hold BC " + SLACK + "$"),
    "end": re.compile(r"^end$"),
}
CHECKS = ["setup WC", "hold WC", "setup BC", "hold BC"]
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
            paths.append(f"{unit:<15} {check:<9} {float(slack):>8.1f}  {start} -> {end}")

    header = (
        f"{'unit':<15} {'cells':>7} {'area um2':>9} {'unrouted':>8} {'DRC':>5} "
        f"{'WC setup':>9} {'WC hold':>8} {'BC setup':>9} {'BC hold':>8}"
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
            + " ".join(f"{slack:>{width}.1f}" for slack, width in zip(slacks, (9, 8, 9, 8)))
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
        table.append("Every unit is routed without DRC violations and meets setup and hold at WC and BC")

    text = "\n".join(table) + "\n"
    (base / args.out).write_text(text)
    sys.stdout.write(text)
    return 1 if problems or failing else 0


if __name__ == "__main__":
    sys.exit(main())
