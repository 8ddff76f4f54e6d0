#!/usr/bin/env python3
"""Report checks for synthesis and layout sign-off."""

import argparse
import json
import os
import re
import subprocess
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read_lines(path):
    path = Path(path)
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    lines = [line.rstrip("\n") for line in path.read_text().splitlines()]
    if not any(line.strip() for line in lines):
        raise ReportError(f"{path} is empty")
    return lines


# Declared counts from the RTL
def elaborate(top, filelist):
    command = ["slang", "--top", top, "-F", filelist, "-q", "--ast-json", "-"]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise ReportError(f"slang could not elaborate {top}:\n{result.stderr}")
    return json.loads(result.stdout)


def declared_counts(design, top, gate_module):
    bodies = {}

    def index(node):
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody" and "addr" in node:
                bodies[str(node["addr"])] = node
            for value in node.values():
                index(value)
        elif isinstance(node, list):
            for value in node:
                index(value)

    index(design)
    gates = {}
    units = {}

    def body_of(instance):
        body = instance["body"]
        if isinstance(body, str):
            body = bodies[body.split()[0]]
        return body

    def parameter(body, name):
        for member in body.get("members", []):
            if member.get("kind") == "Parameter" and member.get("name") == name:
                return int(member["value"])
        return None

    def walk(members, path):
        for member in members:
            kind = member.get("kind")
            if kind == "Instance":
                body = body_of(member)
                name = path + [member["name"]]
                if body["name"] == gate_module:
                    gates[".".join(name)] = parameter(body, "FLOPS")
                    continue
                ungated = parameter(body, "UNGATED_FLOPS")
                if ungated is not None:
                    units[".".join(name)] = ungated
                walk(body.get("members", []), name)
            elif kind == "GenerateBlockArray":
                variable = member.get("loopVariable", " ").split()[-1]
                for block in member.get("members", []):
                    if block.get("kind") != "GenerateBlock" or block.get("isUninstantiated"):
                        continue
                    index_value = parameter(block, variable)
                    if index_value is None:
                        raise ReportError(f"no index for a block of {member['name']}")
                    walk(block.get("members", []), path + [f"{member['name']}[{index_value}]"])
            elif kind == "GenerateBlock" and not member.get("isUninstantiated"):
                walk(member.get("members", []), path + [member["name"]] if member.get("name") else path)

    tops = [m for m in design["design"]["members"] if m.get("kind") == "Instance" and m["name"] == top]
    if len(tops) != 1:
        raise ReportError(f"no single top {top} in the elaborated design")
    body = body_of(tops[0])
    units[""] = parameter(body, "UNGATED_FLOPS")
    if units[""] is None:
        raise ReportError(f"{top} declares no UNGATED_FLOPS")
    walk(body.get("members", []), [])
    missing = [name for name, count in gates.items() if count is None]
    if missing:
        raise ReportError(f"gates without FLOPS: {', '.join(missing)}")
    return gates, units


# Netlist counts from the synthesis report
def netlist_counts(path):
    header = [
        (re.compile(r"registers (\d+)$"), "registers"),
        (re.compile(r"behind \S+ (\d+) gates: (\d+)$"), "gated"),
        (re.compile(r"on the ungated clock: (\d+)$"), "ungated"),
    ]
    gates = {}
    scopes = {}
    totals = {}
    for line in read_lines(path):
        for pattern, key in header:
            match = pattern.match(line)
            if match:
                totals[key] = int(match.group(match.lastindex))
                break
        else:
            match = re.match(r"(gate|ungated) (\S+) (\d+)$", line)
            if not match:
                raise ReportError(f"{path}: cannot read line: {line}")
            kind, name, count = match.groups()
            (gates if kind == "gate" else scopes)[name] = int(count)
    for key in ("registers", "gated", "ungated"):
        if key not in totals:
            raise ReportError(f"{path}: no {key} line")
    if sum(gates.values()) != totals["gated"] or sum(scopes.values()) != totals["ungated"]:
        raise ReportError(f"{path}: the lines do not add up to the totals")
    return gates, scopes, totals


def check_flops(args):
    design = elaborate(args.top, args.filelist)
    declared_gates, declared_units = declared_counts(design, args.top, args.gate_module)
    netlist_gates, netlist_scopes, totals = netlist_counts(args.report)

    # Name each netlist gate by its wrapper instance
    by_wrapper = {}
    for cell, count in netlist_gates.items():
        wrapper = cell.rsplit(".", 1)[0] if "." in cell else cell
        by_wrapper[wrapper] = by_wrapper.get(wrapper, 0) + count

    # Give each ungated scope to the deepest unit that holds it
    unit_counts = {unit: 0 for unit in declared_units}
    for scope, count in netlist_scopes.items():
        path = "" if scope == args.top else scope
        owners = [unit for unit in declared_units if unit == "" or path == unit or path.startswith(unit + ".")]
        unit_counts[max(owners, key=len)] += count

    rows = []
    for gate in sorted(set(declared_gates) | set(by_wrapper)):
        rows.append(("gate", gate, declared_gates.get(gate), by_wrapper.get(gate, 0)))
    for unit in sorted(declared_units):
        rows.append(("ungated", unit or args.top, declared_units[unit], unit_counts[unit]))
    mismatches = [row for row in rows if row[2] != row[3]]

    table = [f"{'kind':8} {'instance':56} {'declared':>8} {'netlist':>8}"]
    for kind, name, declared, found in rows:
        mark = "" if declared == found else "  MISMATCH"
        shown = "-" if declared is None else str(declared)
        table.append(f"{kind:8} {name:56} {shown:>8} {found:>8}{mark}")
    declared_total = sum(declared_gates.values()) + sum(declared_units.values())
    summary = (f"flops: {len(declared_gates)} gates and {len(declared_units)} units compared, "
               f"{len(mismatches)} mismatches, declared {declared_total}, netlist {totals['registers']}")
    table.append(summary)
    Path(args.report).with_name("synth_flop_check.txt").write_text("\n".join(table) + "\n")
    for kind, name, declared, found in mismatches:
        shown = "none" if declared is None else declared
        print(f"flops: {kind} {name} declares {shown}, netlist has {found}")
    print(summary)
    return 1 if mismatches else 0


# Layout sign-off figures
def check_layout(args):
    reports = Path(args.reports)
    figures = {}
    paths = []
    for line in read_lines(reports / "6_signoff.rpt"):
        match = re.match(r"corner (\w+) setup (-?[\d.]+) hold (-?[\d.]+)$", line)
        if match:
            corner, setup, hold = match.groups()
            figures[f"setup {corner}"] = float(setup)
            figures[f"hold {corner}"] = float(hold)
            continue
        match = re.match(r"path (\w+) (\w+) arrival (-?[\d.]+) required (-?[\d.]+) slack (-?[\d.]+)$", line)
        if match:
            paths.append((match.group(1), match.group(2), float(match.group(5))))
            continue
        match = re.match(r"cells (\d+) area ([\d.]+)$", line)
        if match:
            figures["cells"] = int(match.group(1))
            figures["area"] = float(match.group(2))
            continue
        match = re.match(r"nets (\d+) unrouted (\d+)$", line)
        if match:
            figures["nets"] = int(match.group(1))
            figures["unrouted"] = int(match.group(2))
            continue
        raise ReportError(f"6_signoff.rpt: cannot read line: {line}")
    needed = [f"{check} {corner}" for corner in args.corners for check in ("setup", "hold")]
    needed += ["cells", "area", "nets", "unrouted"]
    absent = [name for name in needed if name not in figures]
    if not paths:
        absent.append("combinational path")
    if absent:
        raise ReportError(f"6_signoff.rpt has no {', '.join(absent)}")
    figures["drc"] = route_violations(Path(args.logs) / "5_2_route.log", reports / "5_route_drc.rpt")

    for corner in args.corners:
        print(f"layout: {corner} worst setup slack {figures['setup ' + corner]:.1f} ps, "
              f"worst hold slack {figures['hold ' + corner]:.1f} ps")
    for start, end, slack in paths:
        print(f"layout: {start} to {end} slack {slack:.1f} ps at WC")
    print(f"layout: {figures['drc']} router DRC violations, {figures['unrouted']} of {figures['nets']} nets unrouted")
    print(f"layout: {figures['cells']} cells, {figures['area']:.1f} um2")

    failures = [f"{name} slack {figures[name]:.1f} ps" for name in needed[:2 * len(args.corners)]
                if figures[name] < 0]
    if figures["drc"]:
        failures.append(f"{figures['drc']} DRC violations")
    if figures["unrouted"]:
        failures.append(f"{figures['unrouted']} unrouted nets")
    for failure in failures:
        print(f"layout: FAIL: {failure}")
    return 1 if failures else 0


def route_violations(log, report):
    # The router's log line with the violation count comes from the tool include
    pattern = os.environ.get("ROUTE_VIOLATIONS_RE")
    if not pattern:
        raise ReportError("ROUTE_VIOLATIONS_RE is not set; run the check through make")
    counts = []
    for line in read_lines(log):
        match = re.search(pattern, line)
        if match:
            counts.append(int(match.group(1)))
    if not counts:
        raise ReportError(f"{log} gives no violation count")

    # The router writes one entry of three lines for each violation
    if not report.is_file():
        raise ReportError(f"{report} is missing")
    entries = 0
    for line in report.read_text().splitlines():
        if line.startswith("violation type:"):
            entries += 1
        elif not re.match(r"\s+(srcs:|bbox = )", line) and line.strip():
            raise ReportError(f"{report.name}: cannot read line: {line}")
    if entries != counts[-1]:
        raise ReportError(f"{report.name} lists {entries} violations where the log gives {counts[-1]}")
    return entries


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    flops = commands.add_parser("flops")
    flops.add_argument("report")
    flops.add_argument("--top", required=True)
    flops.add_argument("--filelist", required=True)
    flops.add_argument("--gate-module", default="avc_clock_gate")
    layout = commands.add_parser("layout")
    layout.add_argument("reports")
    layout.add_argument("logs")
    layout.add_argument("--corners", nargs="+", default=["WC", "BC"])
    args = parser.parse_args()
    try:
        return check_flops(args) if args.command == "flops" else check_layout(args)
    except ReportError as error:
        print(f"{args.command}: FAIL: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
