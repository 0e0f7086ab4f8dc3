#!/usr/bin/env python3
"""Print the layout figures of one build from the flow's reports and logs."""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")
SECTIONS = tuple(f"{check} {kind} {corner}" for check in ("setup", "hold") for corner in CORNERS
                 for kind in ("worst", "failing"))
ROUTED = "routed nets"
ROUTED_LINE = re.compile(r"^(signal nets|unrouted nets) (\d+)$|^unrouted (\S+)$")
SDC_DELAY = re.compile(r"^set_(input|output)_delay\s+(-?\d+\.\d+)\s+-clock \[get_clocks \{(\S+)\}\]\s+"
                       r"-(min|max)\s+-add_delay\s+\[get_ports \{(\S+)\}\]$")
SDC_CLOCK = re.compile(r"^create_clock .*\[get_ports \{(\S+)\}\]$")
DEF_PIN = re.compile(r"^- (\S+) \+ NET \S+ .*\+ DIRECTION (INPUT|OUTPUT|INOUT) \+ USE (\S+)$")
ENDPOINT = re.compile(r"^(\S+) \((\S+)\)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+) \((MET|VIOLATED)\)$")
HEADER = re.compile(r"^((max|min)_delay/(setup|hold) group \S+|Required\s+Actual|Endpoint\s+Delay\s+Delay\s+Slack|-+)$")
POWER_TOTAL = re.compile(r"^Total\s+\S+\s+\S+\s+\S+\s+(\S+)\s+100\.0%$")
PATH_CELL = re.compile(r"^\s*(\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+) [\^v] (\S+)/(\S+) \((\S+)\)$")
PATH_SLACK = re.compile(r"^\s*(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)$")
BUFFER_CELL = re.compile(r"_(buf|inv)_\d+$")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def read_metrics(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path} cannot be parsed: {error}") from error


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path} has no {key}")
    return metrics[key]


# CORNER REPORT
def corner_sections(path):
    sections = {}
    routed = {"unrouted": []}
    current = None
    for number, line in enumerate(read_text(path).splitlines(), 1):
        line = line.strip()
        if line in SECTIONS:
            current = sections.setdefault(line, {"endpoints": [], "empty": False})
        elif line == ROUTED:
            current = routed
            sections[ROUTED] = routed
        elif line == "end":
            current = None
            sections["end"] = True
        elif not line:
            continue
        elif current is None:
            raise ReportError(f"{path}:{number}: line outside a section: {line}")
        elif current is routed:
            match = ROUTED_LINE.match(line)
            if not match:
                raise ReportError(f"{path}:{number}: unparsed line: {line}")
            if match.group(1):
                routed[match.group(1)] = int(match.group(2))
            else:
                routed["unrouted"].append(match.group(3))
        elif line == "No paths found.":
            current["empty"] = True
        elif HEADER.match(line):
            continue
        else:
            match = ENDPOINT.match(line)
            if not match:
                raise ReportError(f"{path}:{number}: unparsed line: {line}")
            current["endpoints"].append((match.group(1), float(match.group(5))))
    missing = [name for name in SECTIONS + (ROUTED,) if name not in sections]
    if missing or "end" not in sections:
        raise ReportError(f"{path} is incomplete, missing: {', '.join(missing) or 'end'}")
    for name in SECTIONS:
        section = sections[name]
        if name.startswith(("setup worst", "hold worst")) and not section["endpoints"]:
            raise ReportError(f"{path}: section '{name}' has no endpoint")
        if not section["endpoints"] and not section["empty"]:
            raise ReportError(f"{path}: section '{name}' has neither endpoints nor 'No paths found.'")
    for key in ("signal nets", "unrouted nets"):
        if key not in routed:
            raise ReportError(f"{path}: section '{ROUTED}' has no '{key}' line")
    if routed["signal nets"] == 0:
        raise ReportError(f"{path}: section '{ROUTED}' counts no signal net")
    if routed["unrouted nets"] and not routed["unrouted"]:
        raise ReportError(f"{path}: section '{ROUTED}' counts unrouted nets but names none")
    return sections


# PORT DELAYS
# Every signal port but the clock needs a minimum and a maximum delay in the
# constraints that the final timing read.
def def_ports(path):
    ports = {}
    inside = False
    with open(path) as lines:
        for line in lines:
            line = line.strip()
            if line.startswith("PINS "):
                inside = True
            elif line == "END PINS":
                break
            elif inside and line.startswith("- "):
                match = DEF_PIN.match(line)
                if not match:
                    raise ReportError(f"{path}: unparsed pin: {line}")
                if match.group(3) in ("SIGNAL", "CLOCK"):
                    ports[match.group(1)] = match.group(2)
    if not ports:
        raise ReportError(f"{path} has no signal pin")
    return ports


def ports_without_delays(def_path, sdc_path):
    clocks = set()
    delays = {}
    for line in read_text(sdc_path).splitlines():
        line = line.strip()
        match = SDC_CLOCK.match(line)
        if match:
            clocks.add(match.group(1))
            continue
        match = SDC_DELAY.match(line)
        if match:
            delays.setdefault((match.group(5), match.group(1)), set()).add(match.group(4))
        elif line.startswith(("set_input_delay", "set_output_delay")):
            raise ReportError(f"{sdc_path}: unparsed delay: {line}")
    if not clocks:
        raise ReportError(f"{sdc_path} has no clock on a port")
    missing = []
    ports = def_ports(def_path)
    for port, direction in sorted(ports.items()):
        if port in clocks:
            continue
        wanted = {"INPUT": ["input"], "OUTPUT": ["output"], "INOUT": ["input", "output"]}[direction]
        for kind in wanted:
            found = delays.get((port, kind), set())
            if found != {"min", "max"}:
                missing.append(f"{port} ({kind} {', '.join(sorted({'min', 'max'} - found))})")
    return missing, len(ports) - len(clocks & set(ports))


def worst(*sections):
    endpoints = [endpoint for section in sections for endpoint in section["endpoints"]]
    return min(endpoints, key=lambda endpoint: endpoint[1])


def negative_total(section):
    slacks = [slack for _, slack in section["endpoints"]]
    if any(slack >= 0 for slack in slacks):
        raise ReportError("a failing endpoint has a slack of zero or more")
    return sum(slacks), len(slacks)


# POWER
def power_by_corner(path):
    totals = {}
    corner = None
    for line in read_text(path).splitlines():
        if line.startswith("Corner: "):
            corner = line.split()[1]
        elif corner is not None:
            match = POWER_TOTAL.match(line.strip())
            if match:
                totals[corner] = float(match.group(1))
                corner = None
    for corner in ("slow", "fast"):
        if corner not in totals:
            raise ReportError(f"{path} has no total power at the {corner} corner")
    return totals


# FAILING PATHS
def unit_of(name):
    return name.split(".", 1)[0].split("/", 1)[0] if "." in name else "top"


def failing_paths(path):
    paths = []
    start = end = None
    cells = []
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if line.startswith("Startpoint: "):
            start, end, cells = line.split()[1], None, []
        elif line.startswith("Endpoint: "):
            end = line.split()[1]
        elif "data arrival time" in line and start is not None:
            start_cell = start.split("/")[0]
            cells = [cell for cell in cells if cell[0] != start_cell]
        else:
            match = PATH_CELL.match(line)
            if match and start is not None and end is not None:
                cells.append((match.group(4), match.group(6)))
                continue
            match = PATH_SLACK.match(line)
            if match:
                if start is None or end is None:
                    raise ReportError(f"{path}:{number}: slack without a start or end point")
                buffers = sum(1 for _, cell in cells if BUFFER_CELL.search(cell))
                paths.append((float(match.group(1)), start, end, len(cells), buffers))
                start = end = None
    return [entry for entry in paths if entry[0] < 0]


def report(build, work):
    reports = work / "reports" / PLATFORM / f"sal_{build}" / "base"
    logs = work / "logs" / PLATFORM / f"sal_{build}" / "base"

    sections = corner_sections(reports / "6_corners.rpt")
    slacks = {}
    for check in ("setup", "hold"):
        for corner in CORNERS:
            end, slack = worst(sections[f"{check} worst {corner}"], sections[f"{check} failing {corner}"])
            total, count = negative_total(sections[f"{check} failing {corner}"])
            slacks[check, corner] = (end, slack, total, count)
    routed = sections[ROUTED]

    results = work / "results" / PLATFORM / f"sal_{build}" / "base"
    missing_delays, port_count = ports_without_delays(results / "6_final.def", results / "6_final.sdc")

    final_path = logs / "6_report.json"
    final = read_metrics(final_path)
    die = metric(final, "finish__design__die__area", final_path)
    core = metric(final, "finish__design__core__area", final_path)
    utilization = metric(final, "finish__design__instance__utilization", final_path)
    utilization_stdcell = metric(final, "finish__design__instance__utilization__stdcell", final_path)
    macros = metric(final, "finish__design__instance__count__macros", final_path)
    cells = metric(final, "finish__design__instance__count__stdcell", final_path)

    route_path = logs / "5_2_route.json"
    route = read_metrics(route_path)
    drc = metric(route, "detailedroute__route__drc_errors", route_path)
    antenna_nets = metric(route, "detailedroute__antenna__violating__nets", route_path)
    antenna_pins = metric(route, "detailedroute__antenna__violating__pins", route_path)
    drc_report = reports / "5_route_drc.rpt"
    drc_listed = read_text(drc_report).count("violation type")
    if drc_listed and not drc:
        raise ReportError(f"{drc_report} lists {drc_listed} violations, the route metrics none")

    power = power_by_corner(reports / "6_finish.rpt")

    rows = []
    for check in ("setup", "hold"):
        for corner in CORNERS:
            end, slack, total, count = slacks[check, corner]
            rows.append((f"{check} worst slack, {corner} corner (ns)", f"{slack:+.3f} at {end}"))
            rows.append((f"{check} total negative slack, {corner} corner (ns)", f"{total:.3f} over {count} endpoints"))
    rows += [
        ("signal nets, unrouted", f"{routed['signal nets']:,}, {routed['unrouted nets']}"),
        ("ports with minimum and maximum delays", f"{port_count - len(missing_delays)} of {port_count} (clock left out)"),
        ("die area (um2)", f"{die:,.0f}"),
        ("core area (um2)", f"{core:,.0f}"),
        ("utilization, macros included", f"{100 * utilization:.1f} %"),
        ("utilization of standard cells", f"{100 * utilization_stdcell:.1f} %"),
        ("standard cells", f"{cells:,}"),
        ("macros", f"{macros}"),
        ("detailed-route DRC violations", f"{drc}"),
        ("antenna violations left", f"{antenna_nets} nets, {antenna_pins} pins"),
        ("power, slow corner (mW)", f"{1000 * power['slow']:.1f}"),
        ("power, fast corner (mW)", f"{1000 * power['fast']:.1f}"),
    ]
    print(f"=== layout of the {build} build")
    width = max(len(name) for name, _ in rows)
    for name, value in rows:
        print(f"{name:<{width}}  {value}")

    setup_count = slacks["setup", "slow"][3]
    failing = failing_paths(reports / "6_setup_paths.rpt") if setup_count else []
    if setup_count and not failing:
        raise ReportError(f"{reports / '6_setup_paths.rpt'} has no failing path, though {setup_count} endpoints fail")
    if failing:
        print(f"failing setup paths, slow corner ({len(failing)} worst of {setup_count} endpoints)")
        print("slack (ns)  levels  buffers  unit  start point  end point")
        for slack, start, end, levels, buffers in failing:
            print(f"{slack:+.3f}  {levels}  {buffers}  {unit_of(end)}  {start}  {end}")
    for name in routed["unrouted"]:
        print(f"unrouted net {name}")
    for port in missing_delays:
        print(f"port without a delay: {port}")

    met = {key: value[1] >= 0 and not value[3] for key, value in slacks.items()}
    checks = [(f"{check} {corner}", met[check, corner]) for check in ("setup", "hold") for corner in CORNERS]
    checks += [("every net routed", routed["unrouted nets"] == 0), ("routing DRC clean", drc == 0),
               ("port delays", not missing_delays)]
    print("targets: " + ", ".join(f"{name} {'met' if passed else 'MISSED'}" for name, passed in checks))
    return all(passed for _, passed in checks)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="the build's work folder of the layout flow")
    parser.add_argument("--build", required=True, choices=("source", "receiver"))
    arguments = parser.parse_args()
    try:
        met = report(arguments.build, arguments.work)
    except ReportError as error:
        print(f"layout report of the {arguments.build} build: {error}", file=sys.stderr)
        return 2
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
