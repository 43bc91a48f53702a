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


def copy_tree(destination):
    if os.path.exists(destination):
        shutil.rmtree(destination)

    def skip(folder, names):
        if os.path.abspath(folder) == ROOT:
            return [name for name in names if name in ("build", ".git")]
        return [name for name in names if name == "__pycache__"]

    shutil.copytree(ROOT, destination, ignore=skip, symlinks=True)


# compiler cache settings of the builds, empty when they run without one
BUILD_ENVIRONMENT = {}


def clean_environment(build=False):
    """the copy is built with its own settings, not those of the make that started this script"""
    environment = {name: value for name, value in os.environ.items()
                   if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES", "MAKEFILES")}
    if build:
        environment.update(BUILD_ENVIRONMENT)
    return environment


def run_limited(command, cwd, timeout, log, build=False):
    """run in its own process group; None on a wall-clock time-out"""
    with open(log, "w") as handle:
        try:
            process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                       start_new_session=True, env=clean_environment(build))
        except OSError as error:
            handle.write(f"{error}\n")
            return 127
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def is_unit(test):
    return test.startswith("unit_")


def build(tree, test, jobs, timeout, log):
    """'ok', 'failed' or 'timeout'"""
    if is_unit(test):
        command = MAKE + ["mutant-unit-build", f"MUTANT_TB={test[len('unit_'):]}", f"JOBS={jobs}"]
    else:
        command = MAKE + ["top-build", f"TOP_JOBS={jobs}"]
    code = run_limited(command, tree, timeout, log, build=True)
    if code is None:
        return "timeout"
    return "ok" if code == 0 else "failed"


def run_test(tree, test, seed, timeout, log):
    """'pass', 'fail' or 'timeout', with the line that decided it"""
    if is_unit(test):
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

    if is_unit(test):
        verdicts = [line for line in lines if line.startswith("TEST")]
        last = verdicts[-1] if verdicts else f"exit code {code} without a TEST line"
        passed = code == 0 and last.startswith("TEST PASSED")
        return ("pass" if passed else "fail"), last

    results = [line for line in lines if line.startswith(("PASS ", "FAIL "))]
    if len(results) != 1:
        return "fail", f"exit code {code} with {len(results)} result lines"
    passed = code == 0 and results[0].startswith("PASS ")
    return ("pass" if passed else "fail"), results[0]


def catching_test(row):
    """the drawn test, or the test added for a survivor, which its Result names"""
    added = re.match(r"killed by (\w+) \(seed (\d+)\)", row["Result"])
    if added:
        return added.group(1), added.group(2)
    return row["Test"], row["Seed"]


def enabled_rows(arguments):
    table, _ = read_table(arguments.table)
    return [row for row in table if row["Unit"] in arguments.units]


def baseline(arguments):
    """every test named by an enabled row, on an unchanged copy; the builds first, then the runs side by side"""
    folder = os.path.join(arguments.work, "baseline")
    tree = os.path.join(folder, "tree")
    os.makedirs(folder, exist_ok=True)
    copy_tree(tree)
    tests = sorted({catching_test(row) for row in enabled_rows(arguments)})

    built = {}
    for test, _ in tests:
        target = test if is_unit(test) else "top"
        if target not in built:
            built[target] = build(tree, test, arguments.jobs, arguments.build_timeout,
                                  os.path.join(folder, f"build.{target}.log"))

    def check(test, seed):
        target = test if is_unit(test) else "top"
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
    if not arguments.keep:
        shutil.rmtree(tree)
    return 0


def apply_row(path, row, output):
    """write the file with the row applied to output; False when its line is gone"""
    if not os.path.exists(path):
        return False
    with open(path) as handle:
        lines = handle.read().split("\n")
    # whitespace is compared collapsed, so that a reformatted or joined line still matches its row
    old, new = " ".join(row["Old"].split()), " ".join(row["New"].split())
    places = [index for index, line in enumerate(lines) if old in " ".join(line.split())]
    if not places:
        return False
    hint = int(row["Line"]) - 1
    index = min(places, key=lambda place: abs(place - hint))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + " ".join(lines[index].split()).replace(old, new, 1)
    with open(output, "w") as handle:
        handle.write("\n".join(lines))
    return True


def mutate(tree, row):
    """apply the row to the copy; False when its line is gone"""
    path = os.path.join(tree, row["File"])
    return apply_row(path, row, path)


def classify(arguments, row):
    """(verdict, result line)"""
    name = f"mutant_{row['Id']}"
    folder = os.path.join(arguments.work, row["Id"])
    tree = os.path.join(folder, "tree")
    os.makedirs(folder, exist_ok=True)
    test, seed = catching_test(row)

    reference = os.path.join(arguments.work, "baseline", f"{test}.{seed}.txt")
    if not os.path.exists(reference):
        return "not-run", f"FAIL {name}: no baseline run of {test} seed={seed}"
    with open(reference) as handle:
        verdict = handle.read().strip()
    if verdict != "pass":
        return "not-run", f"FAIL {name}: {test} seed={seed} fails without the mutant ({verdict})"

    copy_tree(tree)
    try:
        if not mutate(tree, row):
            return "line-gone", f"FAIL {name}: line gone from {row['File']}, the row is to be removed"
        built = build(tree, test, arguments.jobs, arguments.build_timeout, os.path.join(folder, "build.log"))
        if built == "failed":
            return "no-build", f"FAIL {name}: does not build, the row is to be removed"
        if built == "timeout":
            return "not-run", f"FAIL {name}: build did not finish within {arguments.build_timeout} s"
        started = time.monotonic()
        outcome, line = run_test(tree, test, seed, arguments.timeout, os.path.join(folder, "run.log"))
        seconds = time.monotonic() - started
    finally:
        if not arguments.keep and os.path.exists(tree):
            shutil.rmtree(tree)

    # a wall-clock time-out is no kill, the testbench's own cycle watchdog is
    if outcome == "timeout":
        return "timeout", f"FAIL {name}: {line}, which is not a kill"
    if outcome == "fail":
        return "killed", f"PASS {name} by {test} seed={seed} in {seconds:.0f} s: {line}"
    result = row["Result"]
    if result.startswith("equivalent"):
        return "survived", f"PASS {name}: survives {test} seed={seed}, {result}"
    if result.startswith("waived"):
        return "survived", f"XFAIL {name}: survived ({result})"
    return "survived", f"FAIL {name}: survived {test} seed={seed}"


def run(arguments):
    table, _ = read_table(arguments.table)
    rows = [row for row in table if row["Id"] == arguments.id]
    if not rows:
        print(f"FAIL mutant_{arguments.id}: no such row in the table")
        return 0
    verdict, line = classify(arguments, rows[0])
    with open(os.path.join(arguments.work, rows[0]["Id"], "verdict.txt"), "w") as handle:
        handle.write(verdict + "\n")
    print(line)
    return 0


def apply(arguments):
    """the mutated file beside an unchanged copy of it in the folder, for an equivalence proof"""
    table, _ = read_table(arguments.table)
    rows = [row for row in table if row["Id"] == arguments.id]
    if not rows:
        raise SystemExit(f"mutant_{arguments.id}: no such row in the table")
    name = os.path.basename(rows[0]["File"])
    gold = os.path.join(arguments.folder, name)
    gate = os.path.join(arguments.folder, name[:-len(".sv")] + "_mutant.sv")
    if not apply_row(gold, rows[0], gate):
        raise SystemExit(f"mutant_{arguments.id}: line gone from {gold}")
    return 0


def record(arguments):
    """write the verdicts into the table; rows that do not build or whose line is gone leave it"""
    table, text = read_table(arguments.table)
    kept = []
    for row in table:
        path = os.path.join(arguments.work, row["Id"], "verdict.txt")
        if not os.path.exists(path):
            kept.append(row)
            continue
        with open(path) as handle:
            verdict = handle.read().strip()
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
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=os.path.join(ROOT, TABLE))
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit of one test run, seconds")
    parser.add_argument("--build-timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--keep", action="store_true", help="keep the mutated copies")
    parser.add_argument("--cache", help="compiler cache folder shared by the copies")
    commands = parser.add_subparsers(dest="command", required=True)
    listing = commands.add_parser("list", help="ids of the rows of the given units")
    listing.add_argument("units", nargs="*")
    reference = commands.add_parser("baseline", help="run the tests of the given units without a mutant")
    reference.add_argument("units", nargs="*")
    single = commands.add_parser("run", help="apply one row to a copy and run its test")
    single.add_argument("id")
    commands.add_parser("record", help="write the verdicts into the table")
    mutant_file = commands.add_parser("apply", help="write the mutated file of one row beside its copy")
    mutant_file.add_argument("id")
    mutant_file.add_argument("folder")
    arguments = parser.parse_args()
    arguments.work = os.path.abspath(arguments.work)
    if arguments.cache and arguments.command in ("baseline", "run"):
        if shutil.which("ccache") is None:
            raise SystemExit("ccache not found: install it (Debian package ccache) or run without --cache")
        # the copies all lie below the base folder, so their compiles hash alike and share objects
        BUILD_ENVIRONMENT.update(OBJCACHE="ccache", CCACHE_DIR=os.path.abspath(arguments.cache),
                                 CCACHE_BASEDIR=arguments.work, CCACHE_NOHASHDIR="1")

    if arguments.command in ("list", "baseline"):
        unknown = [unit for unit in arguments.units if unit not in UNITS]
        if unknown:
            raise SystemExit(f"unknown units: {' '.join(unknown)}")
    if arguments.command == "list":
        print(" ".join(row["Id"] for row in enabled_rows(arguments)))
        return 0
    if arguments.command == "baseline":
        return baseline(arguments)
    if arguments.command == "run":
        return run(arguments)
    if arguments.command == "apply":
        return apply(arguments)
    return record(arguments)


if __name__ == "__main__":
    sys.exit(main())
