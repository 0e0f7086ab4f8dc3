#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants.tsv, or run them against their tests.

draw: adds rows for the units named on the command line, either a number per
unit or, with --total, up to that many rows in all with half of them on
control lines. Lines are drawn with shuf from a fixed random source and each
line's fault is the first operator of OPERATORS that applies. Existing rows
are never changed.

run: applies each row to a copy of the working tree and runs its test, a name
of the test lists followed by any extra plusargs. Only units whose tests all
pass are run. A row is killed when its bench builds and the test then fails.
A fault that does not build, a line that is gone, a time-out or a missing
result is reported and never counted as killed. A survivor fails the run
unless its row carries a waiver.
"""

import argparse
import concurrent.futures
import csv
import glob
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile

TABLE = "dv/mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "waiver"]

# Unit: each RTL file with the unit test that must kill its faults
UNITS = {
    "frame": {"rtl/shared/sal_frame_tx.sv": "frame_tx_source", "rtl/shared/sal_frame_rx.sv": "frame_rx_receiver",
              "rtl/shared/sal_frame_rx_check.sv": "frame_rx_receiver", "rtl/shared/sal_pacer.sv": "frame_tx_source"},
    "sched": {"rtl/source/sal_sched.sv": "sched_random"},
    "repair": {"rtl/source/sal_repair.sv": "repair_random", "rtl/source/sal_repair_ctl.sv": "repair_random",
               "rtl/source/sal_repair_release.sv": "repair_random", "rtl/source/sal_repair_tail.sv": "repair_directed",
               "rtl/source/sal_repair_classify.sv": "repair_random", "rtl/source/sal_repair_search.sv": "repair_random"},
    "dma": {"rtl/shared/sal_host_dma.sv": "dma_source", "rtl/shared/sal_dma_read.sv": "dma_source",
            "rtl/shared/sal_dma_read_tags.sv": "dma_source", "rtl/shared/sal_dma_read_alloc.sv": "dma_source",
            "rtl/shared/sal_slot_alloc.sv": "dma_source",
            "rtl/shared/sal_dma_release.sv": "dma_source", "rtl/shared/sal_dma_place.sv": "dma_receiver",
            "rtl/shared/sal_dma_wdata.sv": "dma_receiver"},
    "tracker": {f"rtl/receiver/sal_tracker{part}.sv": "tracker"
                for part in ("", "_pipe", "_issue", "_place", "_range", "_groups", "_ack", "_classify", "_decide")},
    "wheel": {"rtl/receiver/sal_wheel.sv": "wheel"},
    "aggr": {"rtl/receiver/sal_aggr.sv": "aggr_random", "rtl/receiver/sal_aggr_table.sv": "aggr_random",
             "rtl/receiver/sal_aggr_address.sv": "aggr_random", "rtl/receiver/sal_aggr_min.sv": "aggr_random"},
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
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n", restval="")
        writer.writeheader()
        writer.writerows(rows)


def draw_pool(unit, kind, taken):
    # Candidate lines of one unit and class in the order of its fixed shuffle
    pool = []
    for path in UNITS[unit]:
        for number, text in candidates(path):
            if (path, str(number)) not in taken and (kind == "control") == bool(CONTROL.search(text)):
                pool.append(f"{path}:{number}")
    return shuffled(pool, f"{unit}-{kind}")


def draw_one(unit, kind, rows, pools):
    while pools[(unit, kind)]:
        path, number = pools[(unit, kind)].pop(0).rsplit(":", 1)
        with open(path) as handle:
            text = handle.read().split("\n")[int(number) - 1]
        # A line whose text another row already holds would give the same fault
        if any(row["file"] == path and row["old"] == text.strip() for row in rows):
            continue
        operator, new = mutate(text)
        return {"unit": unit, "file": path, "line": number, "class": kind, "operator": operator,
                "old": text.strip(), "new": new.strip(), "test": UNITS[unit][path]}
    return None


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    if args.total:
        # Up to the total, half of all rows on control lines, units taken in turn
        wanted = {"control": args.total // 2 - sum(row["class"] == "control" for row in rows)}
        wanted["data"] = args.total - len(rows) - max(wanted["control"], 0)
        plan = []
        for kind in ("control", "data"):
            plan += [(args.units[i % len(args.units)], kind) for i in range(max(wanted[kind], 0))]
    else:
        plan = [(unit, kind) for unit in args.units
                for kind, count in (("control", (args.count + 1) // 2), ("data", args.count // 2))
                for _ in range(count)]
    pools = {(unit, kind): draw_pool(unit, kind, taken) for unit, kind in set(plan)}
    for unit, kind in plan:
        row = draw_one(unit, kind, rows, pools)
        if row is None:
            print(f"{unit}: no {kind} line left to draw")
            continue
        row["id"] = str(next_id)
        next_id += 1
        rows.append(row)
        print(f"mutant {row['id']:>3} {unit:<8} {row['file']}:{row['line']} {kind} {row['operator']}")
    write_table(rows)


def apply_row(row, root):
    path = os.path.join(root, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    # The line may have moved or been reformatted since the draw, so the old text
    # is looked up nearby with its spacing ignored
    for index in sorted(range(len(lines)), key=lambda i: abs(i - (number - 1))):
        if " ".join(lines[index].split()) == " ".join(row["old"].split()):
            indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
            lines[index] = indent + row["new"]
            with open(path, "w") as handle:
                handle.write("\n".join(lines))
            return True
    return False


def test_table():
    # Every test of the lists: name to list file, file list, top and plusargs
    tests = {}
    for path in sorted(glob.glob("dv/unit/*/tests.list")) + ["dv/tests/tests.list"]:
        if not os.path.exists(path):
            continue
        with open(path) as handle:
            for line in handle:
                fields = line.split("#")[0].split()
                if len(fields) >= 3:
                    tests[fields[0]] = {"list": path, "plusargs": fields[3:]}
    return tests


def unit_tests(unit, tests):
    return sorted(name for name, test in tests.items() if test["list"] == f"dv/unit/{unit}/tests.list")


def make(arguments, cwd=".", timeout=None):
    command = ["make", "-s", "--no-print-directory"] + arguments
    return subprocess.run(command, cwd=cwd, capture_output=True, text=True, timeout=timeout)


def verdicts(names, args):
    return {(sim, name): open(path).read().strip() if os.path.exists(path) else "missing"
            for name in names for sim in args.simulators
            for path in [os.path.join(args.results, sim, name, "result")]}


def passing_units(units, tests, args):
    # A unit's rows run only when every test of its list passes in every simulator
    ready = []
    for unit in units:
        names = unit_tests(unit, tests)
        if not names:
            print(f"unit {unit}: no tests listed, so its rows were not run")
            continue
        found = verdicts(names, args)
        if any(verdict == "missing" for verdict in found.values()):
            make([f"BUILD={args.build_root}", f"NPROC={args.jobs}", "test", "TESTS=" + " ".join(names)])
            found = verdicts(names, args)
        failing = sorted({name for (sim, name), verdict in found.items() if verdict != "PASS"})
        if failing:
            print(f"unit {unit}: rows not run, because its tests do not all pass: {' '.join(failing)}")
        else:
            ready.append(unit)
    return ready


def copy_tree(work):
    shutil.rmtree(work, ignore_errors=True)
    listed = subprocess.run(["git", "ls-files", "--cached", "--others", "--exclude-standard"],
                            capture_output=True, text=True, check=True).stdout.split("\n")
    for name in listed:
        if name and os.path.isfile(name):
            os.makedirs(os.path.join(work, os.path.dirname(name)), exist_ok=True)
            shutil.copy2(name, os.path.join(work, name))


def run_one(row, tests, args):
    name, *plusargs = row["test"].split()
    if name not in tests:
        return row, f"no test named {name}", False
    work = os.path.join(args.work, row["id"])
    copy_tree(work)
    if row["new"] is not None and not apply_row(row, work):
        return row, "line gone", False

    # A fault that no longer builds is reported, never counted as killed
    settings = ["BUILD=build", "NPROC=1", "VERILATOR_BUILD_JOBS=1", f"TESTS={name}"]
    try:
        lint = make(settings + ["test-lint"], cwd=work, timeout=args.timeout)
    except subprocess.TimeoutExpired:
        return row, "undecided: the build check timed out", False
    if lint.returncode != 0:
        with open(os.path.join(work, "lint.log"), "w") as handle:
            handle.write(lint.stdout + lint.stderr)
        return row, f"does not build ({work}/lint.log)", False

    settings += [f"SIMULATORS={args.simulator}", "TEST_PLUSARGS=" + " ".join(plusargs)]
    try:
        make(settings + ["test"], cwd=work, timeout=args.timeout + 120)
    except subprocess.TimeoutExpired:
        return row, "undecided: no result within the time limit", False
    result = os.path.join(work, "build", "test", args.simulator, name, "result")
    verdict = open(result).read().strip() if os.path.exists(result) else "FAIL no result"
    if verdict == "PASS":
        return row, "survived", False
    if "time-out" in verdict or "no result" in verdict or "bench build failed" in verdict:
        return row, f"undecided: {verdict}", False
    if args.clean:
        shutil.rmtree(work, ignore_errors=True)
    return row, "killed", True


def run(args):
    tests = test_table()
    units = args.units or sorted(UNITS)
    rows = [row for row in read_table() if row["unit"] in units and (not args.ids or row["id"] in args.ids)]
    if not rows:
        print("no mutants selected")
        return 1
    if args.all:
        ready = sorted({row["unit"] for row in rows})
    else:
        ready = passing_units(sorted({row["unit"] for row in rows}), tests, args)
    selected = [row for row in rows if row["unit"] in ready]
    print(f"{len(selected)} of {len(rows)} rows run, from the units {' '.join(ready) or 'none'}")

    # Each test first runs without a fault, so that a kill is never a failure the test already had
    clean = [{"id": "clean-" + re.sub(r"[^A-Za-z0-9_.=-]", "_", test), "unit": "", "file": "", "line": "",
              "operator": "none", "new": None, "test": test} for test in sorted({row["test"] for row in selected})]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baseline = {row["test"]: (outcome, killed) for row, outcome, killed in
                    pool.map(lambda row: run_one(row, tests, args), clean)}
    for test, (outcome, failed_clean) in baseline.items():
        print(f"without a fault, {test}: " + ("fails, so its rows are undecided" if failed_clean else
                                             "passes" if outcome == "survived" else outcome))
    selected_ok = [row for row in selected if baseline[row["test"]][0] == "survived"]

    failed = 0
    for row in selected:
        if row not in selected_ok:
            print(f"mutant {row['id']:>3} {row['unit']:<8} {row['file']}:{row['line']} {row['operator']} "
                  f"against {row['test']}: undecided, the test does not pass without the fault")
            failed += 1
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, killed in pool.map(lambda row: run_one(row, tests, args), selected_ok):
            waived = not killed and row.get("waiver")
            print(f"mutant {row['id']:>3} {row['unit']:<8} {row['file']}:{row['line']} {row['operator']} "
                  f"against {row['test']}: {outcome}" + (f" (waived: {row['waiver']})" if waived else ""))
            failed += not killed and not waived
    print(f"{len(selected) - failed} passed, {failed} failed")
    return 1 if failed or not selected else 0


def prove(args):
    # Sequential equivalence of the unit with and without the fault. The Yosys
    # equiv passes match nets and flops by name, prove each matched net over
    # the last --depth cycles and close the rest by induction. eqy splits the
    # unit into one partition per net first, which did not finish for
    # sal_regs, so the whole unit goes to one run.
    rows = {row["id"]: row for row in read_table()}
    status = 0
    for number in args.ids:
        row = rows[number]
        top = os.path.splitext(os.path.basename(row["file"]))[0]
        work = os.path.join(args.work, f"prove-{number}")
        shutil.rmtree(work, ignore_errors=True)
        sources = sorted(glob.glob("rtl/common/*.sv"), key=lambda path: not path.endswith("_pkg.sv"))
        sources += [path for path in glob.glob(os.path.join(os.path.dirname(row["file"]), "*_pkg.sv"))]
        sources.append(row["file"])
        script = ""
        for side in ("gold", "gate"):
            for path in sources:
                os.makedirs(os.path.join(work, side, os.path.dirname(path)), exist_ok=True)
                shutil.copy2(path, os.path.join(work, side, path))
            if side == "gate" and not apply_row(row, os.path.join(work, side)):
                print(f"mutant {number}: line gone")
                status = 1
                break
            script += (f"read_slang --top {top} " + " ".join(f"{side}/{path}" for path in sources) +
                       f"\nprep -flatten -top {top}\nmemory_map\nopt_clean\nrename {top} {side}\n"
                       f"design -stash {side}\n")
        else:
            script += ("design -copy-from gold -as gold gold\ndesign -copy-from gate -as gate gate\n"
                       "equiv_make gold gate equiv\nhierarchy -top equiv\nasync2sync\n"
                       f"equiv_simple -seq {args.depth}\nequiv_induct -seq {args.depth}\nequiv_status -assert\n")
            with open(os.path.join(work, "mutant.ys"), "w") as handle:
                handle.write(script)
            try:
                result = subprocess.run(["yosys", "-q", "-l", "equiv.log", "mutant.ys"], cwd=work,
                                        capture_output=True, text=True, timeout=args.timeout)
                proved = result.returncode == 0
            except subprocess.TimeoutExpired:
                proved = False
            verdict = "equivalent" if proved else "not proved"
            print(f"mutant {number}: {verdict} ({work}/equiv.log)")
            status |= not proved
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=4)
    draw_parser.add_argument("--total", type=int, default=0)
    draw_parser.add_argument("units", nargs="+", choices=sorted(UNITS))
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    run_parser.add_argument("--timeout", type=int, default=1800)
    run_parser.add_argument("--build-root", default="build")
    run_parser.add_argument("--work", default="build/mutants")
    run_parser.add_argument("--results", default="build/test")
    run_parser.add_argument("--simulators", nargs="+", default=["verilator", "simulator"])
    run_parser.add_argument("--simulator", default="simulator")
    run_parser.add_argument("--clean", action="store_true")
    run_parser.add_argument("--all", action="store_true", help="run the rows of units whose tests fail as well")
    run_parser.add_argument("--ids", nargs="+", help="only these rows")
    run_parser.add_argument("units", nargs="*")
    prove_parser = sub.add_parser("prove")
    prove_parser.add_argument("--depth", type=int, default=5)
    prove_parser.add_argument("--timeout", type=int, default=3600)
    prove_parser.add_argument("--work", default="build/mutants")
    prove_parser.add_argument("ids", nargs="+")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "prove": prove}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
