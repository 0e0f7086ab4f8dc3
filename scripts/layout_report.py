#!/usr/bin/env python3
"""Print the layout figures of one build from the flow's reports and logs."""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
SECTIONS = ("setup worst slow", "setup failing slow", "hold worst fast", "hold failing fast")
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
    current = None
    for number, line in enumerate(read_text(path).splitlines(), 1):
        line = line.strip()
        if line in SECTIONS:
            current = sections.setdefault(line, {"endpoints": [], "empty": False})
        elif line == "end":
            current = None
            sections["end"] = True
        elif not line:
            continue
        elif current is None:
            raise ReportError(f"{path}:{number}: line outside a section: {line}")
        elif line == "No paths found.":
            current["empty"] = True
        elif HEADER.match(line):
            continue
        else:
            match = ENDPOINT.match(line)
            if not match:
                raise ReportError(f"{path}:{number}: unparsed line: {line}")
            current["endpoints"].append((match.group(1), float(match.group(5))))
    missing = [name for name in SECTIONS if name not in sections]
    if missing or "end" not in sections:
        raise ReportError(f"{path} is incomplete, missing: {', '.join(missing) or 'end'}")
    for name in SECTIONS:
        section = sections[name]
        if name.startswith(("setup worst", "hold worst")) and not section["endpoints"]:
            raise ReportError(f"{path}: section '{name}' has no endpoint")
        if not section["endpoints"] and not section["empty"]:
            raise ReportError(f"{path}: section '{name}' has neither endpoints nor 'No paths found.'")
    return sections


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
    setup_end, setup_slack = worst(sections["setup worst slow"], sections["setup failing slow"])
    setup_total, setup_count = negative_total(sections["setup failing slow"])
    hold_end, hold_slack = worst(sections["hold worst fast"], sections["hold failing fast"])
    hold_total, hold_count = negative_total(sections["hold failing fast"])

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

    rows = [
        ("setup worst slack, slow corner (ns)", f"{setup_slack:+.3f} at {setup_end}"),
        ("setup total negative slack, slow corner (ns)", f"{setup_total:.3f} over {setup_count} endpoints"),
        ("hold worst slack, fast corner (ns)", f"{hold_slack:+.3f} at {hold_end}"),
        ("hold total negative slack, fast corner (ns)", f"{hold_total:.3f} over {hold_count} endpoints"),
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

    failing = failing_paths(reports / "6_setup_paths.rpt") if setup_count else []
    if setup_count and not failing:
        raise ReportError(f"{reports / '6_setup_paths.rpt'} has no failing path, though {setup_count} endpoints fail")
    if failing:
        print(f"failing setup paths, slow corner ({len(failing)} worst of {setup_count} endpoints)")
        print("slack (ns)  levels  buffers  unit  start point  end point")
        for slack, start, end, levels, buffers in failing:
            print(f"{slack:+.3f}  {levels}  {buffers}  {unit_of(end)}  {start}  {end}")

    setup_met = setup_slack >= 0 and not setup_count
    hold_met = hold_slack >= 0 and not hold_count
    print(f"targets: setup {'met' if setup_met else 'MISSED'}, hold {'met' if hold_met else 'MISSED'}, "
          f"routing DRC {'clean' if drc == 0 else 'NOT CLEAN'}")
    return setup_met and hold_met and drc == 0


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
