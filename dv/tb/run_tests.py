#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import subprocess
import sys


def read_cases(path):
    cases = []
    with open(path) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if fields:
                cases.append((fields[0], int(fields[1]) if len(fields) > 1 else 1))
    return cases


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for line in handle:
            fields = line.strip().split(None, 1)
            if fields and not fields[0].startswith("#"):
                known[fields[0]] = fields[1] if len(fields) > 1 else ""
    return known


def run_case(binary, name, seed, timeout, log_dir):
    command = [binary, f"+test={name}", f"+seed={seed}", "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    try:
        done = subprocess.run(command, capture_output=True, text=True, timeout=timeout)
        output, code = done.stdout, done.returncode
        errors = done.stderr
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout.decode() if isinstance(expired.stdout, bytes) else (expired.stdout or "")
        errors = ""
        code = None
    if log_dir:
        with open(os.path.join(log_dir, f"{name}.{seed}.log"), "w") as handle:
            handle.write(output)
            handle.write(errors)
    lines = output.splitlines()
    result = [line for line in lines if line.startswith(("PASS ", "FAIL "))]
    figures = [line for line in lines if line.startswith(f"{name}: ")]
    if code is None:
        return False, figures, f"FAIL {name} seed={seed}: no result within {timeout} s"
    if len(result) != 1:
        tail = errors.strip().splitlines()[-1:] or ["no output"]
        return False, figures, f"FAIL {name} seed={seed}: exit code {code} without a result line ({tail[0]})"
    passed = result[0].startswith("PASS ") and code == 0
    line = result[0]
    if not passed and "assertion failed" in line:
        first = next((text for text in lines if "%Error" in text), "")
        line = line.replace(", see the message above", f" ({first.strip()})" if first else "")
    return passed, figures, line


LONG_PREFIXES = ("perf_throughput", "perf_mirror_throughput", "perf_mirror_isolation", "perf_isolation",
                 "mirror_random", "perf_", "drain_random", "sequence_wrap", "random_", "hazard")


def rank(name):
    for position, prefix in enumerate(LONG_PREFIXES):
        if name.startswith(prefix):
            return position
    return len(LONG_PREFIXES)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--binary", required=True)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--known", default="")
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--log-dir", default="")
    parser.add_argument("--only", nargs="*", default=[])
    parser.add_argument("--results", default="")
    arguments = parser.parse_args()

    cases = read_cases(arguments.cases)
    if arguments.only:
        cases = [case for case in cases if case[0] in arguments.only]
    known = read_known(arguments.known) if arguments.known else {}
    if arguments.log_dir:
        os.makedirs(arguments.log_dir, exist_ok=True)

    passed = failed = 0
    results = []
    # the longest tests start first, to keep them off the end of the run; results keep the list order
    start_order = sorted(range(len(cases)), key=lambda index: (rank(cases[index][0]), index))
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = {}
        for index in start_order:
            name, seed = cases[index]
            futures[index] = pool.submit(run_case, arguments.binary, name, seed, arguments.timeout, arguments.log_dir)
        for index, (name, seed) in enumerate(cases):
            ok, figures, line = futures[index].result()
            for figure in figures:
                print(figure)
            if ok:
                passed += 1
            elif name in known:
                line = f"XFAIL {name} seed={seed}: {line.split(': ', 1)[-1]}"
            else:
                failed += 1
            print(line)
            results.append(line)
            sys.stdout.flush()

    if arguments.results:
        with open(arguments.results, "w") as handle:
            handle.write("\n".join(results) + "\n")

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
