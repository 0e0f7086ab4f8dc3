#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants.tsv, or run them against their tests.

draw: adds rows for the units named on the command line. Lines are drawn with
shuf from a fixed random source, half from control lines and half from the
rest, and each line's fault is the first operator of OPERATORS that applies.
Existing rows are never changed.

run: applies each row to a copy of the repository and runs its test under
Verilator. A row is killed when the test builds and then fails. A build error
removes nothing by itself: it is reported so the row can be dropped by hand.
A wall-clock time-out is a survivor.
"""

import argparse
import concurrent.futures
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile

TABLE = "dv/mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]

# Unit: each RTL file with the unit test that must kill its faults
UNITS = {
    "frame": {"rtl/shared/sal_frame_tx.sv": "frame_tx_source", "rtl/shared/sal_frame_rx.sv": "frame_rx_receiver",
              "rtl/shared/sal_frame_rx_check.sv": "frame_rx_receiver", "rtl/shared/sal_pacer.sv": "frame_tx_source"},
    "sched": {"rtl/source/sal_sched.sv": "sched_random"},
    "repair": {"rtl/source/sal_repair.sv": "repair_random", "rtl/source/sal_repair_ctl.sv": "repair_random",
               "rtl/source/sal_repair_release.sv": "repair_random", "rtl/source/sal_repair_tail.sv": "repair_directed"},
    "dma": {"rtl/shared/sal_host_dma.sv": "dma_source", "rtl/shared/sal_dma_read.sv": "dma_source",
            "rtl/shared/sal_dma_release.sv": "dma_source", "rtl/shared/sal_dma_place.sv": "dma_receiver",
            "rtl/shared/sal_dma_wdata.sv": "dma_receiver"},
    "tracker": {f"rtl/receiver/sal_tracker{part}.sv": "tracker"
                for part in ("", "_pipe", "_issue", "_place", "_range", "_groups", "_ack")},
    "wheel": {"rtl/receiver/sal_wheel.sv": "wheel"},
    "aggr": {"rtl/receiver/sal_aggr.sv": "aggr_random", "rtl/receiver/sal_aggr_table.sv": "aggr_random"},
    "regs": {"rtl/shared/sal_regs.sv": "regs_receiver"},
}

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("eq-ne", r" == ", " != "),
    ("ne-eq", r" != ", " == "),
    ("and-or", r" && ", " || "),
    ("or-and", r" \|\| ", " && "),
    ("ge-gt", r" >= ", " > "),
    ("lt-le", r" < ", " <= "),
    ("gt-ge", r" > ", " >= "),
    ("add-sub", r" \+ ", " - "),
    ("sub-add", r" - ", " + "),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("drop-invert", r"~(?=[A-Za-z_(])", ""),
    ("bitand-bitor", r" & ", " | "),
]

CONTROL = re.compile(r"valid|ready|\ben\b|_en\b|state|busy|pending|done|stall|accept|grant|issue|start|last|error|init")
SKIP = re.compile(r"^\s*(//|logic\b|input\b|output\b|localparam\b|parameter\b|typedef\b|import\b|module\b|\.|`)")


def candidates(path):
    lines = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            code = text.split("//")[0]
            if SKIP.match(text) or not code.strip():
                continue
            if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                lines.append((number, text.rstrip("\n")))
    return lines


def mutate(text):
    code, sep, comment = text.partition("//")
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            return name, re.sub(pattern, replacement, code, count=1) + sep + comment
    return None, None


def shuffled(items, seed):
    # shuf reads its randomness from a fixed stream so a draw can be repeated
    with tempfile.NamedTemporaryFile() as source:
        block = hashlib.sha256(seed.encode()).digest()
        for _ in range(4096):
            source.write(block)
            block = hashlib.sha256(block).digest()
        source.flush()
        result = subprocess.run(["shuf", "--random-source", source.name],
                                input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.split("\n") if line]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return [row for row in csv.DictReader((line for line in handle if not line.startswith("#")),
                                               delimiter="\t")]


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        handle.write("# One-line RTL faults, deliberate test bugs applied to a copy by scripts/mutants.py run.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for unit in args.units:
        files = UNITS[unit]
        pool = {"control": [], "data": []}
        for path in files:
            for number, text in candidates(path):
                if (path, str(number)) not in taken:
                    pool["control" if CONTROL.search(text) else "data"].append(f"{path}:{number}")
        for kind, count in (("control", (args.count + 1) // 2), ("data", args.count // 2)):
            for entry in shuffled(pool[kind], f"{unit}-{kind}")[:count]:
                path, number = entry.rsplit(":", 1)
                with open(path) as handle:
                    text = handle.read().split("\n")[int(number) - 1]
                operator, new = mutate(text)
                rows.append({"id": str(next_id), "unit": unit, "file": path, "line": number, "class": kind,
                             "operator": operator, "old": text.strip(), "new": new.strip(),
                             "test": files[path]})
                next_id += 1
    write_table(rows)


def apply_row(row, root):
    path = os.path.join(root, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    # The line may have moved since the draw, so the old text is looked up nearby
    for index in sorted(range(len(lines)), key=lambda i: abs(i - (number - 1))):
        if lines[index].strip() == row["old"]:
            indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
            lines[index] = indent + row["new"]
            with open(path, "w") as handle:
                handle.write("\n".join(lines))
            return True
    return False


def run_one(row, args):
    work = os.path.join(args.build, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    tracked = subprocess.run(["git", "ls-files"], capture_output=True, text=True, check=True).stdout.split()
    for name in tracked:
        os.makedirs(os.path.join(work, os.path.dirname(name)), exist_ok=True)
        shutil.copy2(name, os.path.join(work, name))
    if not apply_row(row, work):
        return row, "gone"
    command = ["make", "-s", "test", f"TESTS={row['test']}", "SIMULATORS=verilator"]
    try:
        result = subprocess.run(command, cwd=work, capture_output=True, text=True, timeout=args.timeout)
    except subprocess.TimeoutExpired:
        return row, "survived (time-out)"
    binary = os.path.join(work, "build", "test", "verilator", row["test"], "obj", "sim")
    if not os.path.exists(binary):
        return row, "build error"
    return row, "killed" if result.returncode != 0 else "survived"


def run(args):
    rows = [row for row in read_table() if not args.units or row["unit"] in args.units]
    if not rows:
        print("no mutants selected")
        return 1
    survivors = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome in pool.map(lambda row: run_one(row, args), rows):
            print(f"mutant {row['id']:>3} {row['unit']:<8} {row['file']}:{row['line']} {row['operator']}: {outcome}")
            survivors += outcome != "killed"
    print(f"{len(rows) - survivors} passed, {survivors} failed")
    return 1 if survivors else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=4)
    draw_parser.add_argument("units", nargs="+", choices=sorted(UNITS))
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    run_parser.add_argument("--timeout", type=int, default=1800)
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("units", nargs="*")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
