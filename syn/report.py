#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

LANE_UNITS = {"gfl_fec_enc", "gfl_align", "gfl_rs_dec"}

LINE_PATTERNS = {
    "unit": re.compile(r"^unit (\S+)$"),
    "cells": re.compile(r"^cells (\d+)$"),
    "registers": re.compile(r"^registers (\d+)$"),
    "area": re.compile(r"^area (-?\d+\.\d)$"),
    "macros": re.compile(r"^macros (\d+) (\S+)$"),
    "wns": re.compile(r"^wns (-?\d+\.\d|none)$"),
    "tns": re.compile(r"^tns (-?\d+\.\d)$"),
    "path": re.compile(r"^path (\d+) (-?\d+\.\d) (\d+) (\S+) (\S+)$"),
    "reg2reg": re.compile(r"^reg2reg (?:(-?\d+\.\d) (\d+) (\S+) (\S+)|none|(skipped))$"),
    "in2out": re.compile(r"^in2out (?:(-?\d+\.\d) (\d+) (\S+) (\S+)|none|(skipped))$"),
    "end": re.compile(r"^end$"),
}
REQUIRED = ["unit", "cells", "registers", "area", "macros", "wns", "tns", "reg2reg", "in2out", "end"]


def parse_summary(path, unit):
    """Returns the fields of one summary file, or a list of problems."""
    problems = []
    fields = {"paths": []}
    if not path.is_file():
        return None, [f"{unit}: no summary ({path})"]
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for key, pattern in LINE_PATTERNS.items():
            match = pattern.match(line)
            if match:
                break
        else:
            problems.append(f"{unit}: unparsed line {number}: {line!r}")
            continue
        if key == "path":
            fields["paths"].append(
                {
                    "rank": int(match.group(1)),
                    "slack": float(match.group(2)),
                    "depth": int(match.group(3)),
                    "start": match.group(4),
                    "end": match.group(5),
                }
            )
        elif key in fields:
            problems.append(f"{unit}: line {number} repeats {key}")
        else:
            fields[key] = match.groups()
    for key in REQUIRED:
        if key not in fields:
            problems.append(f"{unit}: missing {key} line")
    if problems:
        return None, problems
    if fields["unit"][0] != unit:
        return None, [f"{unit}: summary is for {fields['unit'][0]}"]
    if fields["wns"][0] != "none" and not fields["paths"]:
        return None, [f"{unit}: slack given but no path listed"]
    return fields, []


def main():
    parser = argparse.ArgumentParser(description="Collects the per-unit synthesis summaries")
    parser.add_argument("--dir", required=True, help="build/syn")
    parser.add_argument("--lanes", type=int, default=8)
    parser.add_argument("--out", default="report.txt", help="file name under --dir")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    base = Path(args.dir)
    rows = []
    problems = []
    failing = []
    lines = []
    for unit in args.units:
        fields, unit_problems = parse_summary(base / unit / "summary.txt", unit)
        if unit_problems:
            problems.extend(unit_problems)
            continue
        cells = int(fields["cells"][0])
        registers = int(fields["registers"][0])
        area = float(fields["area"][0])
        macros = fields["macros"][1]
        wns = fields["wns"][0]
        tns = float(fields["tns"][0])
        reg_slack = fields["reg2reg"][0] or fields["reg2reg"][4] or "none"
        if wns == "none":
            verdict = "no paths"
        elif float(wns) < 0:
            verdict = "not met"
            failing.append(unit)
        else:
            verdict = "met"
        note = "no registers, stub" if registers == 0 else ""
        rows.append((unit, cells, registers, area, wns, tns, reg_slack, verdict, macros, note))
        for path in fields["paths"]:
            lines.append(
                f"{unit:<15} {path['rank']:<7} {path['slack']:>9.1f} {path['depth']:>5}"
                f"  {path['start']} -> {path['end']}"
            )
        for kind in ("reg2reg", "in2out"):
            if fields[kind][0] is not None:
                slack, depth, start, end = fields[kind][:4]
                lines.append(
                    f"{unit:<15} {kind:<7} {float(slack):>9.1f} {int(depth):>5}"
                    f"  {start} -> {end}"
                )

    header = (
        f"{'unit':<15} {'cells':>8} {'regs':>7} {'area um2':>10} {'WNS ps':>9} "
        f"{'TNS ps':>10} {'reg2reg':>9}  {'timing':<8} macros"
    )
    table = [
        "Synthesis at 360 MHz (2778 ps), ASAP7 slow corner, before placement",
        "",
        header,
        "-" * len(header),
    ]
    total_cells = 0
    total_area = 0.0
    for unit, cells, registers, area, wns, tns, reg_slack, verdict, macros, note in rows:
        table.append(
            f"{unit:<15} {cells:>8} {registers:>7} {area:>10.1f} {wns:>9} {tns:>10.1f} "
            f"{reg_slack:>9}  {verdict:<8} {macros} {note}".rstrip()
        )
        copies = args.lanes if unit in LANE_UNITS else 1
        if unit != "gfl_top":
            total_cells += cells * copies
            total_area += area * copies
    if total_cells:
        table.append("-" * len(header))
        table.append(
            f"{'units x copies':<15} {total_cells:>8} {'':>7} {total_area:>10.1f}"
            f"  (lane units counted {args.lanes} times)"
        )
    table.append("")
    table.append("Worst paths (rank or kind, slack ps, logic depth in cells)")
    table.extend(lines)
    table.append("")
    for problem in problems:
        table.append(f"FAILED: {problem}")
    if failing:
        table.append("Timing not met in: " + ", ".join(failing))
    if not problems and not failing:
        table.append("Every unit meets 2778 ps at the slow corner")

    text = "\n".join(table) + "\n"
    (base / args.out).write_text(text)
    sys.stdout.write(text)
    return 1 if problems or failing else 0


if __name__ == "__main__":
    sys.exit(main())
