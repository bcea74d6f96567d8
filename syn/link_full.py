#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

INSTANCE_START = re.compile(r"^  (gfl_\w+) #\($")
INSTANCE_END = re.compile(r"^  \) (\S+) +\($")
PARAMETER = re.compile(r"^    \.(\w+)\((\d+)'b([01]+)\),?$")
CONNECTION = re.compile(r"^    \.(\w+)\(")
MODULE = re.compile(r"^module (\S+)\((.*)$")


def read_ports(header_lines):
    text = " ".join(header_lines)
    text = text[text.index("(") + 1 : text.rindex(")")]
    return {name.strip() for name in text.split(",") if name.strip()}


def scan_unit(path):
    """Returns the module name and port names of a flat unit netlist."""
    modules = []
    header = None
    ports = set()
    with open(path) as netlist:
        for line in netlist:
            if header is not None:
                header.append(line)
                if ");" in line:
                    ports = read_ports(header)
                    header = None
                continue
            match = MODULE.match(line)
            if match:
                modules.append(match.group(1))
                header = [line]
                if ");" in line:
                    ports = read_ports(header)
                    header = None
    if len(modules) != 1:
        sys.exit(f"link_full: FAILED, {path} holds {len(modules)} modules, expected one")
    return modules[0], ports


def rewrite_shell(path, lanes):
    """Drops the black boxes' parameters and names each encoder by its lane."""
    lines = []
    instances = []
    parameters = None
    box = None
    with open(path) as netlist:
        for line in netlist:
            line = line.rstrip("\n")
            if parameters is None:
                match = INSTANCE_START.match(line)
                if match:
                    box = match.group(1)
                    parameters = {}
                    continue
                lines.append(line)
                if instances and instances[-1]["open"]:
                    if line == "  );":
                        instances[-1]["open"] = False
                    else:
                        connection = CONNECTION.match(line)
                        if connection:
                            instances[-1]["ports"].add(connection.group(1))
                continue
            match = PARAMETER.match(line)
            if match:
                parameters[match.group(1)] = int(match.group(3), 2)
                continue
            match = INSTANCE_END.match(line)
            if not match:
                sys.exit(f"link_full: FAILED, unparsed parameter line in {path}: {line!r}")
            module = box
            if box == "gfl_fec_enc":
                module = f"gfl_fec_enc_lane{parameters['LANE_ID']}"
            if "NUM_LANES" in parameters and parameters["NUM_LANES"] != lanes:
                sys.exit(
                    f"link_full: FAILED, {match.group(1)} has NUM_LANES "
                    f"{parameters['NUM_LANES']}, expected {lanes}"
                )
            lines.append(f"  {module} {match.group(1)} (")
            instances.append({"name": match.group(1), "module": module, "ports": set(), "open": True})
            parameters = None
    if parameters is not None:
        sys.exit(f"link_full: FAILED, {path} ends inside an instance")
    return lines, instances


def main():
    parser = argparse.ArgumentParser(
        description="Links the gfl_top netlist with black-boxed units to the unit netlists"
    )
    parser.add_argument("--shell", required=True, help="gfl_top netlist with units as black boxes")
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("units", nargs="+", help="module=netlist, one per unit module")
    args = parser.parse_args()

    shell_lines, instances = rewrite_shell(args.shell, args.lanes)

    # UNIT NETLISTS
    units = {}
    for item in args.units:
        module, _, path = item.partition("=")
        if not path or not Path(path).is_file():
            sys.exit(f"link_full: FAILED, no netlist for {module} ({path})")
        name, ports = scan_unit(path)
        units[module] = {"path": path, "name": name, "ports": ports}

    # CHECKS
    used = set()
    for instance in instances:
        unit = units.get(instance["module"])
        if unit is None:
            sys.exit(f"link_full: FAILED, no netlist given for {instance['module']}")
        missing = instance["ports"] - unit["ports"]
        if missing:
            sys.exit(
                f"link_full: FAILED, {instance['name']} connects ports that "
                f"{unit['path']} lacks: {' '.join(sorted(missing))}"
            )
        used.add(instance["module"])
    unused = set(units) - used
    if unused:
        sys.exit(f"link_full: FAILED, netlists given but not instantiated: {' '.join(sorted(unused))}")
    if len(instances) != len(used) + 2 * (args.lanes - 1):
        sys.exit(f"link_full: FAILED, {len(instances)} unit instances for {args.lanes} lanes")

    # OUTPUT
    # Each unit module is renamed to the name the top netlist uses for it
    with open(args.out, "w") as out:
        out.write("// Generated by syn/link_full.py from the gfl_top and unit netlists\n")
        out.write("\n".join(shell_lines) + "\n")
        for module in sorted(units):
            unit = units[module]
            with open(unit["path"]) as netlist:
                for line in netlist:
                    if line.startswith(f"module {unit['name']}("):
                        line = f"module {module}(" + line[len(f"module {unit['name']}(") :]
                    out.write(line)
    print(f"link_full: {len(instances)} unit instances of {len(units)} modules linked into {args.out}")


if __name__ == "__main__":
    main()
