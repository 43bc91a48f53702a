#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from draw import ROOT, TABLE, UNITS, read_table, write_table  # noqa: E402

MAKE = ["make", "--no-print-directory", "-f", "Makefile", "-f", "dv/mutants/mutants.mk"]
TOP_BINARY = os.path.join("build", "harness", "obj", "Vgdv_tb_top")
BUILD_TIMEOUT = 1800
CACHE = {}


def copy_tree(destination):
    def skip(folder, names):
        top = os.path.abspath(folder) == ROOT
        return [name for name in names if name == "__pycache__" or (top and name in ("build", ".git"))]

    shutil.rmtree(destination, ignore_errors=True)
    shutil.copytree(ROOT, destination, ignore=skip, symlinks=True)


def run_limited(command, tree, timeout, log, environment=None):
    """exit code, or None on a wall-clock time-out"""
    # the copy builds with its own make settings, not those of the make that started this script
    inherited = {name: value for name, value in os.environ.items()
                 if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES", "MAKEFILES")}
    with open(log, "w") as handle:
        try:
            process = subprocess.Popen(command, cwd=tree, stdout=handle, stderr=subprocess.STDOUT,
                                       start_new_session=True, env={**inherited, **(environment or {})})
        except OSError as error:
            handle.write(f"{error}\n")
            return 127
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def build(tree, test, jobs, log):
    if test.startswith("unit_"):
        command = MAKE + ["mutant-unit-build", f"MUTANT_TB={test[len('unit_'):]}", f"JOBS={jobs}"]
    else:
        command = MAKE + ["top-build", f"TOP_JOBS={jobs}"]
    code = run_limited(command, tree, BUILD_TIMEOUT, log, CACHE)
    return "timeout" if code is None else "ok" if code == 0 else "failed"


def run_test(tree, test, seed, timeout, log):
    """'pass', 'fail' or 'timeout', with the line that decided it"""
    if test.startswith("unit_"):
        binary = os.path.join(tree, "build", "unit", test[len("unit_"):], "tb")
        command = [binary, "+verilator+rand+reset+2", f"+verilator+seed+{seed}", f"+seed={seed}"]
    else:
        binary = os.path.join(tree, TOP_BINARY)
        command = [binary, f"+test={test}", f"+seed={seed}", "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    code = run_limited(command, tree, timeout, log)
    if code is None:
        return "timeout", f"no result within {timeout} s"
    with open(log, errors="replace") as handle:
        lines = handle.read().splitlines()

    if test.startswith("unit_"):
        verdicts = [line for line in lines if line.startswith("TEST")]
        last = verdicts[-1] if verdicts else f"exit code {code} without a TEST line"
        return ("pass" if code == 0 and last.startswith("TEST PASSED") else "fail"), last
    results = [line for line in lines if line.startswith(("PASS ", "FAIL "))]
    if len(results) != 1:
        return "fail", f"exit code {code} with {len(results)} result lines"
    return ("pass" if code == 0 and results[0].startswith("PASS ") else "fail"), results[0]


def catching_test(row):
    # a test added for a survivor is named in the result
    added = re.match(r"killed by (\w+) \(seed (\d+)\)", row["Result"])
    return (added.group(1), added.group(2)) if added else (row["Test"], row["Seed"])


def baseline(arguments):
    folder = os.path.join(arguments.work, "baseline")
    tree = os.path.join(folder, "tree")
    os.makedirs(folder, exist_ok=True)
    copy_tree(tree)
    table, _ = read_table(arguments.table)
    tests = sorted({catching_test(row) for row in table if row["Unit"] in arguments.units})

    # every build first, then the runs side by side
    built = {}
    for test, _ in tests:
        target = test if test.startswith("unit_") else "top"
        if target not in built:
            built[target] = build(tree, test, arguments.jobs, os.path.join(folder, f"build.{target}.log"))

    def check(test, seed):
        target = test if test.startswith("unit_") else "top"
        if built[target] != "ok":
            return f"fail: build {built[target]}"
        outcome, line = run_test(tree, test, seed, arguments.timeout, os.path.join(folder, f"{test}.{seed}.log"))
        return "pass" if outcome == "pass" else f"fail: {line}"

    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        verdicts = list(pool.map(lambda pair: check(*pair), tests))
    for (test, seed), verdict in zip(tests, verdicts):
        with open(os.path.join(folder, f"{test}.{seed}.txt"), "w") as handle:
            handle.write(verdict + "\n")
        print(f"baseline {test} seed={seed}: {verdict}")
    shutil.rmtree(tree)


def apply_row(path, row, output):
    """False when the line is gone"""
    if not os.path.exists(path):
        return False
    with open(path) as handle:
        lines = handle.read().split("\n")

    # whitespace is compared collapsed, so that a reformatted or joined line still matches its row
    old, new = " ".join(row["Old"].split()), " ".join(row["New"].split())
    places = [index for index, line in enumerate(lines) if old in " ".join(line.split())]
    if not places:
        return False
    index = min(places, key=lambda place: abs(place - int(row["Line"]) + 1))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + " ".join(lines[index].split()).replace(old, new, 1)
    with open(output, "w") as handle:
        handle.write("\n".join(lines))
    return True


def classify(arguments, row):
    """(verdict, result line)"""
    name = f"mutant_{row['Id']}"
    folder = os.path.join(arguments.work, row["Id"])
    tree = os.path.join(folder, "tree")
    os.makedirs(folder, exist_ok=True)
    test, seed = catching_test(row)

    # a test that fails without the mutant kills nothing
    reference = os.path.join(arguments.work, "baseline", f"{test}.{seed}.txt")
    if not os.path.exists(reference):
        return "not-run", f"FAIL {name}: no baseline run of {test} seed={seed}"
    with open(reference) as handle:
        verdict = handle.read().strip()
    if verdict != "pass":
        return "not-run", f"FAIL {name}: {test} seed={seed} fails without the mutant ({verdict})"

    copy_tree(tree)
    try:
        path = os.path.join(tree, row["File"])
        if not apply_row(path, row, path):
            return "line-gone", f"FAIL {name}: line gone from {row['File']}, the row is to be removed"
        built = build(tree, test, arguments.jobs, os.path.join(folder, "build.log"))
        if built == "failed":
            return "no-build", f"FAIL {name}: does not build, the row is to be removed"
        if built == "timeout":
            return "not-run", f"FAIL {name}: build did not finish within {BUILD_TIMEOUT} s"
        started = time.monotonic()
        outcome, line = run_test(tree, test, seed, arguments.timeout, os.path.join(folder, "run.log"))
        seconds = time.monotonic() - started
    finally:
        shutil.rmtree(tree, ignore_errors=True)

    # a wall-clock time-out is no kill, the testbench's own cycle watchdog is
    if outcome == "timeout":
        return "timeout", f"FAIL {name}: {line}, which is not a kill"
    if outcome == "fail":
        return "killed", f"PASS {name} by {test} seed={seed} in {seconds:.0f} s: {line}"
    if row["Result"].startswith("equivalent"):
        return "survived", f"PASS {name}: survives {test} seed={seed}, {row['Result']}"
    if row["Result"].startswith("waived"):
        return "survived", f"XFAIL {name}: survived ({row['Result']})"
    return "survived", f"FAIL {name}: survived {test} seed={seed}"


def find_row(arguments):
    return next((row for row in read_table(arguments.table)[0] if row["Id"] == arguments.id), None)


def run(arguments):
    row = find_row(arguments)
    if not row:
        print(f"FAIL mutant_{arguments.id}: no such row in the table")
        return
    verdict, line = classify(arguments, row)
    with open(os.path.join(arguments.work, row["Id"], "verdict.txt"), "w") as handle:
        handle.write(verdict + "\n")
    print(line)


def apply(arguments):
    # the mutated file beside its unchanged copy, for an equivalence proof
    row = find_row(arguments)
    if not row:
        raise SystemExit(f"mutant_{arguments.id}: no such row in the table")
    name = os.path.basename(row["File"])
    gold = os.path.join(arguments.folder, name)
    if not apply_row(gold, row, os.path.join(arguments.folder, name[:-len(".sv")] + "_mutant.sv")):
        raise SystemExit(f"mutant_{arguments.id}: line gone from {gold}")


def record(arguments):
    table, text = read_table(arguments.table)
    kept = []
    for row in table:
        path = os.path.join(arguments.work, row["Id"], "verdict.txt")
        verdict = open(path).read().strip() if os.path.exists(path) else None
        if verdict in ("no-build", "line-gone"):
            print(f"mutant_{row['Id']}: {verdict}, row removed")
            continue
        if verdict == "killed" and not row["Result"].startswith("killed by"):
            row["Result"] = "killed"
        elif verdict == "survived" and not row["Result"].startswith(("equivalent", "waived")):
            row["Result"] = "survived"
        elif verdict == "timeout" and row["Result"] == "not run":
            row["Result"] = "time-out"
        kept.append(row)
    write_table(kept, text, arguments.table)


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit of one test run, seconds")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--cache", help="compiler cache folder shared by the copies")
    commands = parser.add_subparsers(dest="command", required=True)
    commands.add_parser("list", help="ids of the rows of the given units").add_argument("units", nargs="*")
    commands.add_parser("baseline", help="run the tests of the given units without a mutant").add_argument(
        "units", nargs="*")
    commands.add_parser("run", help="apply one row to a copy and run its test").add_argument("id")
    commands.add_parser("record", help="write the verdicts into the table")
    mutant_file = commands.add_parser("apply", help="write the mutated file of one row beside its copy")
    mutant_file.add_argument("id")
    mutant_file.add_argument("folder")
    arguments = parser.parse_args()
    arguments.work = os.path.abspath(arguments.work)

    unknown = set(getattr(arguments, "units", [])) - set(UNITS)
    if unknown:
        raise SystemExit(f"unknown units: {' '.join(sorted(unknown))}")
    if arguments.cache:
        # the copies all lie below the work folder, so their compiles hash alike and share objects
        CACHE.update(OBJCACHE="ccache", CCACHE_DIR=os.path.abspath(arguments.cache), CCACHE_BASEDIR=arguments.work,
                     CCACHE_NOHASHDIR="1")
    if arguments.command == "list":
        table, _ = read_table(arguments.table)
        print(" ".join(row["Id"] for row in table if row["Unit"] in arguments.units))
    else:
        {"baseline": baseline, "run": run, "record": record, "apply": apply}[arguments.command](arguments)
