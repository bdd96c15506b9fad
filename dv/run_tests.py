#!/usr/bin/env python3
import argparse
import hashlib
import os
import shlex
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

PASS_MARK = "TEST PASSED"


class ListError(Exception):
    pass


def read_lines(path):
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if line:
            yield number, line


def parse_tests(path):
    tests = {}
    for number, line in read_lines(path):
        fields = line.split()
        if len(fields) < 4:
            raise ListError(f"{path}:{number}: expected name, file list, top, plusargs, seed")
        name, file_list, top, *plusargs, seed = fields
        if not seed.isdigit():
            raise ListError(f"{path}:{number}: seed '{seed}' is not a number")
        if any(not arg.startswith("+") for arg in plusargs):
            raise ListError(f"{path}:{number}: plusargs must start with '+'")
        if name in tests:
            raise ListError(f"{path}:{number}: test {name} listed twice")
        tests[name] = dict(name=name, file_list=file_list, top=top, plusargs=plusargs, seed=int(seed))
    return tests


def parse_known(path, tests):
    known = {}
    for number, line in read_lines(path):
        fields = line.split(None, 1)
        if len(fields) < 2:
            raise ListError(f"{path}:{number}: expected a test name and a reason")
        if fields[0] not in tests:
            raise ListError(f"{path}:{number}: {fields[0]} is not in the test list")
        known[fields[0]] = fields[1]
    return known


def fill(template, test):
    values = dict(filelist=test["file_list"], top=test["top"], seed=test["seed"],
                  plusargs=" ".join(shlex.quote(arg) for arg in test["plusargs"]))
    return shlex.split(template.format(**values))


def run_command(command, log_path, cwd, timeout):
    """Run one command into a log; give (outcome, seconds), outcome None on a clean exit."""
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, start_new_session=True)
        except OSError as error:
            log.write(f"cannot start: {error}\n")
            return f"cannot start {command[0]}", 0.0
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return f"timeout after {timeout} s", time.monotonic() - start
    seconds = time.monotonic() - start
    if code < 0:
        return f"killed by signal {-code}", seconds
    if code != 0:
        return f"exit {code}", seconds
    return None, seconds


def check_pass(outcome, log_path):
    if outcome:
        return outcome
    if PASS_MARK not in Path(log_path).read_text(errors="replace"):
        return f"no '{PASS_MARK}'"
    return None


def missing_inputs(test, root):
    file_list = root / test["file_list"]
    if not file_list.is_file():
        return f"missing file list {test['file_list']}"
    return None


def build_key(test):
    digest = hashlib.sha1(test["file_list"].encode()).hexdigest()[:8]
    return f"{test['top']}_{digest}"


# Every model build gets all cores, because the builds only overlap at the
# start and the largest one would otherwise compile alone on one core. The C++
# is compiled at -O0: the top-level testbench puts most of its code in one
# file, which took over fifteen minutes at -O1 and one minute at -O0, while
# the tests run only about twice as long.
def verilator_build(key, test, out, root, timeout, jobs):
    model_dir = out / "verilator" / key
    model_dir.mkdir(parents=True, exist_ok=True)
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
               "--x-assign", "unique", "--x-initial", "unique", "-j", str(jobs),
               "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0",
               "-f", test["file_list"], "--top-module", test["top"], "-Mdir", str(model_dir)]
    outcome, _ = run_command(command, out / f"build_{key}.log", root, timeout)
    return (f"build {outcome}" if outcome else None), model_dir / f"V{test['top']}"


def run_simulator(test, out, root, timeout):
    log_path = out / f"{test['name']}.simulator.log"
    outcome, seconds = run_command(fill(os.environ["SIM_RUN"], test), log_path, root, timeout)
    return check_pass(outcome, log_path), seconds


def run_verilator(test, binary, out, root, timeout):
    log_path = out / f"{test['name']}.verilator.log"
    # Registers start from random values here and from x in the simulator.
    command = [str(binary), f"+seed={test['seed']}", "+verilator+rand+reset+2"]
    if test["seed"]:
        command.append(f"+verilator+seed+{test['seed']}")
    command += test["plusargs"]
    outcome, seconds = run_command(command, log_path, root, timeout)
    return check_pass(outcome, log_path), seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--build-timeout", type=int, default=900)
    args = parser.parse_args()

    root = Path.cwd()
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    if "SIM_RUN" not in os.environ:
        sys.exit("run_tests: SIM_RUN is not set, run through make")
    try:
        tests = parse_tests(args.list)
        known = parse_known(args.known, tests)
    except (OSError, ListError) as error:
        sys.exit(f"run_tests: {error}")
    if not tests:
        sys.exit(f"run_tests: no tests in {args.list}")

    # BUILD AND RUN
    results = {}
    runnable = {}
    for name, test in tests.items():
        problem = missing_inputs(test, root)
        if problem:
            results[(name, "simulator")] = (problem, 0.0)
            results[(name, "verilator")] = (problem, 0.0)
        else:
            runnable[name] = test
    builds = {build_key(test): test for test in runnable.values()}

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        build_runs = {key: pool.submit(verilator_build, key, test, out, root, args.build_timeout,
                                       args.jobs)
                      for key, test in builds.items()}
        simulator_runs = {name: pool.submit(run_simulator, test, out, root, args.timeout)
                          for name, test in runnable.items()}
        verilator_runs = {}
        for name, test in runnable.items():
            problem, binary = build_runs[build_key(test)].result()
            if problem:
                results[(name, "verilator")] = (problem, 0.0)
            else:
                verilator_runs[name] = pool.submit(run_verilator, test, binary, out, root, args.timeout)
        for name, future in simulator_runs.items():
            results[(name, "simulator")] = future.result()
        for name, future in verilator_runs.items():
            results[(name, "verilator")] = future.result()

    # REPORT
    passed = failed = unexpected = 0
    for (name, simulator), (problem, seconds) in sorted(results.items()):
        if problem is None:
            passed += 1
            status = "XPASS" if name in known else "PASS"
        else:
            failed += 1
            status = "XFAIL" if name in known else "FAIL"
            unexpected += name not in known
        detail = problem or ""
        if status == "XPASS":
            detail = "listed as known failing, remove it from the list"
        elif status == "XFAIL":
            detail = f"{problem} (known: {known[name]})"
        print(f"{status:5} {name:32} {simulator:9} {seconds:7.1f} s  {detail}".rstrip())
    print(f"logs in {out}")
    known_failures = failed - unexpected
    if known_failures:
        print(f"{known_failures} known failures, listed in the known-failing list")
    print(f"{passed} passed, {unexpected} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
