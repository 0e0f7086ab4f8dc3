#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
from pathlib import Path


def read_waivers(path):
    waivers = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 3 or not all(fields):
            raise ValueError(f"{path}:{number}: expected 'file | source text | reason'")
        waivers.append({"file": fields[0], "text": fields[1], "reason": fields[2], "row": number, "used": 0})
    return waivers


def read_info(path):
    """Per source file: {line: hits} and [(line, hits)] of its branches."""
    files = {}
    current = None
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        if raw.startswith("SF:"):
            current = files.setdefault(raw[3:], {"lines": {}, "branches": []})
        elif raw.startswith("DA:"):
            line, hits = raw[3:].split(",")[:2]
            current["lines"][int(line)] = max(current["lines"].get(int(line), 0), int(hits))
        elif raw.startswith("BRDA:"):
            fields = raw[5:].split(",")
            hits = 0 if fields[3] == "-" else int(fields[3])
            current["branches"].append((int(fields[0]), hits))
        elif raw in ("end_of_record", "TN:") or raw.startswith(("TN:", "FN", "LF:", "LH:", "BRF:", "BRH:")):
            continue
        else:
            raise ValueError(f"{path}:{number}: line not understood: {raw}")
    return files


def read_cover_points(path):
    """{unit.name: hits} of the cover properties, summed over instances."""
    points = {}
    for number, raw in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not raw.startswith("C '"):
            continue
        key, _, count = raw[3:].rpartition("' ")
        fields = dict(field.split("\x02", 1) for field in key.split("\x01") if "\x02" in field)
        if fields.get("t") != "user":
            continue
        module = fields.get("page", "").rpartition("/")[2]
        hierarchy = fields.get("h", "")
        if module.startswith("sal_") and module.endswith("_cover") and ".u_cover." in hierarchy:
            name = f"{module[len('sal_'):-len('_cover')]}.{hierarchy.partition('.u_cover.')[2]}"
        else:
            name = f"{module}.{fields.get('o', number)}"
        points[name] = points.get(name, 0) + int(count)
    return points


def read_plan(path):
    """Cover points named in the plan's table, as unit.name."""
    points = []
    rows = path.read_text().splitlines()
    for number, raw in enumerate(rows):
        match = re.match(r"\s*\* - ``(c_\w+)``\s*$", raw)
        if not match:
            continue
        unit = re.match(r"\s*- (\w+)\s*$", rows[number + 1]) if number + 1 < len(rows) else None
        if not unit:
            raise ValueError(f"{path}:{number + 2}: the unit of {match.group(1)} is not understood")
        points.append(f"{unit.group(1)}.{match.group(1)}")
    if not points:
        raise ValueError(f"{path}: no cover point found in the plan")
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, type=Path, help="merged coverage file")
    parser.add_argument("--info", required=True, type=Path, help="info file to write")
    parser.add_argument("--waivers", required=True, type=Path)
    parser.add_argument("--prefix", default="rtl/")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--misses", type=Path, help="file for the uncovered lines and branches")
    parser.add_argument("--enforce", action="store_true", help="fail when a figure is under the target")
    parser.add_argument("--plan", type=Path, default=Path("doc/test_plan.rst"),
                        help="test plan whose table names the cover points")
    parser.add_argument("--lists", nargs="*", type=Path, default=[],
                        help="file lists whose RTL files are named when they hold no coverage point")
    args = parser.parse_args()

    if not args.data.is_file():
        print(f"coverage: {args.data} does not exist")
        return 1
    result = subprocess.run(["verilator_coverage", "--write-info", str(args.info), str(args.data)],
                            capture_output=True, text=True)
    if result.returncode != 0 or not args.info.is_file():
        print(f"coverage: verilator_coverage failed on {args.data}: {result.stderr.strip()}")
        return 1
    try:
        waivers = read_waivers(args.waivers)
        files = read_info(args.info)
        cover_points = read_cover_points(args.data)
        plan = read_plan(args.plan)
    except (OSError, ValueError) as error:
        print(f"coverage: {error}")
        return 1
    # Rows of the waiver list whose file is "cover" name a cover point of the plan.
    cover_waivers = [waiver for waiver in waivers if waiver["file"] == "cover"]
    waivers = [waiver for waiver in waivers if waiver["file"] != "cover"]

    rtl = {name: data for name, data in files.items() if name.startswith(args.prefix)}
    if not rtl:
        print(f"coverage: no file under {args.prefix} in {args.data}")
        return 1

    # WAIVERS
    waived_lines = set()
    for name in rtl:
        source = Path(name).read_text().splitlines() if Path(name).is_file() else []
        points = set(rtl[name]["lines"]) | {line for line, _ in rtl[name]["branches"]}
        for waiver in waivers:
            if waiver["file"] != name:
                continue
            for number, text in enumerate(source, 1):
                if number in points and text.strip() == waiver["text"]:
                    waived_lines.add((name, number))
                    waiver["used"] += 1

    # TALLY
    rows = []
    totals = [0, 0, 0, 0, 0]
    misses = []
    for name in sorted(rtl):
        data = rtl[name]
        lines = {line: hits for line, hits in data["lines"].items() if (name, line) not in waived_lines}
        branches = [(line, hits) for line, hits in data["branches"] if (name, line) not in waived_lines]
        waived = len(data["lines"]) - len(lines) + len(data["branches"]) - len(branches)
        line_hit = sum(1 for hits in lines.values() if hits > 0)
        branch_hit = sum(1 for _, hits in branches if hits > 0)
        rows.append((name, line_hit, len(lines), branch_hit, len(branches), waived))
        for index, value in enumerate((line_hit, len(lines), branch_hit, len(branches), waived)):
            totals[index] += value
        misses += [f"{name}:{line}: line never run" for line, hits in sorted(lines.items()) if hits == 0]
        misses += [f"{name}:{line}: branch never taken" for line, hits in branches if hits == 0]

    width = max(len(row[0]) for row in rows)
    print(f"{'file':<{width}}  {'lines':>15}  {'branches':>15}  waived")
    for name, line_hit, line_total, branch_hit, branch_total, waived in rows:
        print(f"{name:<{width}}  {line_hit:>5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
              f"  {branch_hit:>5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%  {waived}")
    # Files with only continuous assignments or declarations have no point, and
    # neither has a module no Verilator bench instantiates.
    listed = set()
    for file_list in args.lists:
        listed |= {line.strip() for line in file_list.read_text().splitlines()
                   if line.strip().startswith(args.prefix) and line.strip().endswith(".sv")}
    for name in sorted(listed - set(rtl)):
        print(f"{name:<{width}}  no coverage point")
    line_share = percent(totals[0], totals[1])
    branch_share = percent(totals[2], totals[3])
    print(f"{'total':<{width}}  {totals[0]:>5}/{totals[1]:<5} {line_share:5.1f}%"
          f"  {totals[2]:>5}/{totals[3]:<5} {branch_share:5.1f}%  {totals[4]}")
    # COVER POINTS
    status = 0
    waived_points = {waiver["text"]: waiver for waiver in cover_waivers}
    missed_points = []
    print()
    width = max(len(name) for name in set(plan) | set(cover_points))
    print(f"{'cover point':<{width}}  {'hits':>9}")
    for name in plan + sorted(set(cover_points) - set(plan)):
        if name not in cover_points:
            print(f"{name:<{width}}  {'absent':>9}")
            print(f"coverage: cover point {name} of the plan is not in {args.data}")
            status = 1
            continue
        hits = cover_points[name]
        note = "" if name in plan else "  not in the plan"
        if name in waived_points:
            waived_points[name]["used"] += 1
            note = "  waived: " + waived_points[name]["reason"]
            if hits > 0:
                print(f"coverage: cover point {name} is waived but was hit")
                status = 1
        elif hits == 0 and name in plan:
            missed_points.append(name)
            misses.append(f"{name}: cover point never hit")
        print(f"{name:<{width}}  {hits:>9}{note}")
    hit_points = sum(1 for name in plan if cover_points.get(name, 0) > 0)
    print(f"{'total':<{width}}  {hit_points:>4}/{len(plan):<4} of the plan hit, {len(waived_points)} waived")
    if args.misses:
        args.misses.write_text("".join(miss + "\n" for miss in misses))
    for waiver in cover_waivers:
        if waiver["text"] not in plan:
            print(f"coverage: waiver row {waiver['row']} names {waiver['text']}, which is not in the plan")
            status = 1
    if missed_points:
        print(f"coverage: {len(missed_points)} cover points of the plan were never hit: {' '.join(missed_points)}")

    for waiver in waivers:
        if waiver["used"] == 0:
            print(f"coverage: waiver row {waiver['row']} matches no covered line of {waiver['file']}")
            status = 1
    below = False
    for kind, share in (("line", line_share), ("branch", branch_share)):
        if share < args.target:
            print(f"coverage: {kind} coverage {share:.1f}% is below the target of {args.target:.0f}%")
            below = True
    if not below:
        print(f"coverage: line {line_share:.1f}% and branch {branch_share:.1f}% meet the target of {args.target:.0f}%")
    if (below or missed_points) and args.enforce:
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
