#!/usr/bin/env python3
import argparse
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
    except (OSError, ValueError) as error:
        print(f"coverage: {error}")
        return 1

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
    if args.misses:
        args.misses.write_text("".join(miss + "\n" for miss in misses))

    status = 0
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
    if below and args.enforce:
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
