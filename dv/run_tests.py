#!/usr/bin/env python3
import argparse
import hashlib
import json
import os
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

PASS_MARK = "TEST PASSED"
SIMULATORS = ("simulator", "verilator")
RUNS_FIELD = "runs="
TIMEOUT_FIELD = "timeout="
RESULTS = "results.json"
# The control file leaves the testbenches, checkers and macro models out of
# line and branch coverage, which the report reads for the RTL only.
COVERAGE_OPTIONS = ["--coverage-line", "--coverage-user", "dv/coverage.vlt"]


class ListError(Exception):
    pass


def read_lines(path):
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if line:
            yield number, line


def parse_runs(path, number, word):
    names = word[len(RUNS_FIELD):].split(",")
    unknown = [name for name in names if name not in SIMULATORS]
    if unknown or len(set(names)) != len(names):
        raise ListError(f"{path}:{number}: '{word}' must name {' or '.join(SIMULATORS)}, each once")
    return tuple(name for name in SIMULATORS if name in names)


def parse_tests(path):
    """Give the tests of a list: name, file list, top, optional runs= and timeout= fields, plusargs, seed."""
    tests = {}
    for number, line in read_lines(path):
        fields = line.split()
        if len(fields) < 4:
            raise ListError(f"{path}:{number}: expected name, file list, top, plusargs, seed")
        name, file_list, top, *middle, seed = fields
        simulators = SIMULATORS
        timeout = None
        if middle and middle[0].startswith(RUNS_FIELD):
            simulators = parse_runs(path, number, middle.pop(0))
        if middle and middle[0].startswith(TIMEOUT_FIELD):
            value = middle.pop(0)[len(TIMEOUT_FIELD):]
            if not value.isdigit() or int(value) == 0:
                raise ListError(f"{path}:{number}: time-out '{value}' is not a number of seconds")
            timeout = int(value)
        plusargs = middle
        if not seed.isdigit():
            raise ListError(f"{path}:{number}: seed '{seed}' is not a number")
        if any(not arg.startswith("+") for arg in plusargs):
            raise ListError(f"{path}:{number}: plusargs must start with '+'")
        if name in tests:
            raise ListError(f"{path}:{number}: test {name} listed twice")
        tests[name] = dict(name=name, file_list=file_list, top=top, plusargs=plusargs, seed=int(seed),
                           simulators=simulators, timeout=timeout)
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


# Time-outs of tests and model builds count processor seconds of each
# process, so that a loaded machine does not fail them. The wall clock stops
# a run that hangs without using the processor, at WALL_FACTOR times the
# limit.
WALL_FACTOR = 4
CPU_SIGNALS = (signal.SIGXCPU, signal.SIGKILL)


# Processor seconds of every command run, summed for the report.
PROCESSOR_SECONDS = [0.0]
PROCESSOR_LOCK = threading.Lock()


def wait_counted(process, deadline):
    """Wait for a process until the deadline; give its exit code, or None past the deadline."""
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            with PROCESSOR_LOCK:
                PROCESSOR_SECONDS[0] += usage.ru_utime + usage.ru_stime
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode
        if deadline is not None and time.monotonic() > deadline:
            return None
        time.sleep(0.2)


def run_command(command, log_path, cwd, timeout, append=False, cpu_limit=None):
    """Run one command into a log; give (outcome, seconds), outcome None on a clean exit."""
    start = time.monotonic()
    with open(log_path, "a" if append else "w") as log:
        log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        if cpu_limit and command:
            command = ["sh", "-c", 'ulimit -t "$0" && exec "$@"', str(cpu_limit)] + command
        try:
            if not command:
                raise OSError("empty command")
            process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, start_new_session=True)
        except OSError as error:
            log.write(f"cannot start: {error}\n")
            return f"cannot start {command[0] if command else 'an empty command'}", 0.0
        code = wait_counted(process, start + timeout)
        if code is None:
            os.killpg(process.pid, signal.SIGKILL)
            wait_counted(process, None)
            return f"timeout after {timeout} s", time.monotonic() - start
    seconds = time.monotonic() - start
    if cpu_limit and -code in CPU_SIGNALS:
        return f"timeout after {cpu_limit} s of processor time", seconds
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


# MODEL BUILD
# Every model build gets all cores, because the builds only overlap at the
# start and the largest one would otherwise compile alone on one core. The
# generated C++ is split into files, which the model's makefile compiles in
# parallel at OPT_FAST and OPT_SLOW. To keep the compile short, the clocked
# logic is compiled at -O1 and the code that runs once at -O0. Every file
# costs the compiler about 0.7 s of processor time before its first line, so
# the files are split at 20,000 lines and not 5,000, which took a fifth off
# the compile of a top-level model. Verilator inlines every task that a test
# calls into the coroutine of that test, often tens of thousands of lines
# long, which took about one per cent of the processor time of the two
# slowest runs. A file that holds more than TEST_CODE_LINES
# of initial or coroutine code, and less than that of other code, is compiled
# like the code that runs once.
VERILATOR_OPTIONS = ["--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal",
                     "--x-assign", "unique", "--x-initial", "unique",
                     "--output-split", "20000", "--output-split-cfuncs", "5000"]
OPT_FAST = "-O1"
OPT_SLOW = "-O0"
TEST_CODE_LINES = 1000


def initial_code(path):
    """Lines of initial or coroutine functions in a generated C++ file, and lines in all."""
    lines = start = number = 0
    initial = False
    for number, line in enumerate(path.read_text(errors="replace").splitlines()):
        if line.endswith("{") and line[:1] not in ("", " ", "\t", "}", "#", "/"):
            start = number
            initial = line.startswith("VlCoroutine") or "_eval_initial" in line
        elif line == "}" and initial:
            lines += number - start
    return lines, number + 1


def write_opt_makefile(model_dir):
    """Write the optimisation settings read after the model's own makefile; give the files set apart."""
    lines = [f"OPT_FAST = {OPT_FAST}", f"OPT_SLOW = {OPT_SLOW}"]
    apart = []
    for source in sorted(model_dir.glob("*.cpp")):
        code, total = initial_code(source)
        if code <= TEST_CODE_LINES or total - code > TEST_CODE_LINES:
            continue
        apart.append(source.name)
        # Private, so that the precompiled headers, which are prerequisites,
        # keep their own flags. The file takes the header precompiled for the
        # code that runs once, because a header compiled at other flags is
        # refused.
        lines.append(f"{source.stem}.o: private OPT_FAST = $(OPT_SLOW)")
        lines.append(f"{source.stem}.o: private VK_PCH_I_FAST = $(VK_PCH_I_SLOW)")
        lines.append(f"{source.stem}.o: $(VK_PCH_H).slow.gch")
    (model_dir / "opt.mk").write_text("\n".join(lines) + "\n")
    return apart


# RUNTIME LIBRARY
# Every model links the same objects of Verilator's runtime library, built by
# the same commands, so the first build compiles them and the others link
# copies. The copies are made newer than the model's makefile, on which make
# rebuilds them. The shared objects are cleared at the start of every run.
RUNTIME_LOCK = threading.Lock()


def runtime_objects(model_dir, prefix):
    """Runtime library objects that a model's makefile lists."""
    names = []
    listing = False
    for line in (model_dir / f"{prefix}_classes.mk").read_text().splitlines():
        if line.startswith(("VM_GLOBAL_FAST", "VM_GLOBAL_SLOW")):
            listing = True
        elif listing and line.startswith("  "):
            names.append(line.strip().rstrip("\\").strip() + ".o")
        else:
            listing = False
    return [name for name in names if name != ".o"]


def reuse_runtime(model_dir, make, objects, out, log_path, root, timeout, jobs):
    """Link or build the runtime objects of one model; give (outcome, seconds)."""
    plan = subprocess.run(make + ["--no-print-directory", "-n", "-B"] + objects, cwd=root, capture_output=True,
                          text=True)
    if plan.returncode != 0:
        return None, 0.0
    key = hashlib.sha1((plan.stdout + "\n".join(objects)).encode()).hexdigest()[:12]
    cache = out / "verilator" / "runtime" / key
    with RUNTIME_LOCK:
        if all((cache / name).is_file() for name in objects):
            for name in objects:
                target = model_dir / name
                target.unlink(missing_ok=True)
                os.link(cache / name, target)
                os.utime(target)
            with open(log_path, "a") as log:
                log.write(f"runtime objects linked from {cache}\n")
            return None, 0.0
        outcome, seconds = run_command(make + ["-j", str(jobs)] + objects, log_path, root, WALL_FACTOR * timeout,
                                       append=True, cpu_limit=timeout)
        if outcome is None:
            cache.mkdir(parents=True, exist_ok=True)
            for name in objects:
                (cache / name).unlink(missing_ok=True)
                os.link(model_dir / name, cache / name)
        return outcome, seconds


def verilator_build(key, test, out, root, timeout, jobs, options=(), log_name=None):
    """Verilate and compile one model; give (problem, binary, seconds)."""
    model_dir = out / "verilator" / key
    model_dir.mkdir(parents=True, exist_ok=True)
    log_path = out / (log_name or f"build_{key}.log")
    command = (["verilator"] + VERILATOR_OPTIONS + list(options)
               + ["-f", test["file_list"], "--top-module", test["top"], "-Mdir", str(model_dir)])
    outcome, seconds = run_command(command, log_path, root, WALL_FACTOR * timeout, cpu_limit=timeout)
    binary = model_dir / f"V{test['top']}"
    if outcome:
        return f"build {outcome}", binary, seconds
    apart = write_opt_makefile(model_dir)
    with open(log_path, "a") as log:
        log.write(f"compiled at {OPT_SLOW}: {' '.join(apart) or 'none'}\n")
    make = ["make", "-C", str(model_dir), "-f", f"V{test['top']}.mk", "-f", "opt.mk"]
    outcome, make_seconds = reuse_runtime(model_dir, make, runtime_objects(model_dir, f"V{test['top']}"), out,
                                          log_path, root, timeout, jobs)
    seconds += make_seconds
    if outcome:
        return f"build {outcome}", binary, seconds
    command = make + ["-j", str(jobs), "-l", str(jobs)]
    outcome, make_seconds = run_command(command, log_path, root, max(1, WALL_FACTOR * timeout - int(seconds)),
                                        append=True, cpu_limit=timeout)
    seconds += make_seconds
    if outcome:
        return f"build {outcome}", binary, seconds
    if not binary.is_file():
        return "build wrote no model", binary, seconds
    return None, binary, seconds


def run_simulator(test, out, root, timeout):
    log_path = out / f"{test['name']}.simulator.log"
    outcome, seconds = run_command(fill(os.environ["SIM_RUN"], test), log_path, root, WALL_FACTOR * timeout,
                                   cpu_limit=timeout)
    return check_pass(outcome, log_path), seconds, None


def run_verilator(test, binary, out, root, timeout):
    log_path = out / f"{test['name']}.verilator.log"
    data_path = out / "data" / f"{test['name']}.dat"
    # Registers start from random values here and from x in the simulator.
    command = [str(binary), f"+seed={test['seed']}", "+verilator+rand+reset+2",
               f"+verilator+coverage+file+{data_path}"]
    if test["seed"]:
        command.append(f"+verilator+seed+{test['seed']}")
    command += test["plusargs"]
    outcome, seconds = run_command(command, log_path, root, WALL_FACTOR * timeout, cpu_limit=timeout)
    problem = check_pass(outcome, log_path)
    if problem is None and not data_path.is_file():
        problem = "no coverage data written"
    return problem, seconds, str(data_path) if problem is None else None


# ORDER
# Model builds start first, those that serve most tests before the rest,
# because every Verilator run waits for its model. The longest simulator
# runs follow, so that they overlap the builds. Each build compiles with as
# many jobs as the run has, and none starts while the load is above that.
def simulator_order(tests, default_timeout):
    return sorted(tests, key=lambda test: -(test["timeout"] or default_timeout))


def build_order(builds, tests):
    users = {key: sum(build_key(test) == key for test in tests) for key in builds}
    return sorted(builds, key=lambda key: -users[key])


def run_all(tests, root, out, jobs, timeout, build_timeout):
    """Build every Verilator model once and run every test; give results and build times."""
    results = {}
    runnable = {}
    for name, test in tests.items():
        problem = missing_inputs(test, root)
        if problem:
            for simulator in test["simulators"]:
                results[(name, simulator)] = (problem, 0.0, None)
        else:
            runnable[name] = test
    in_simulator = [test for test in runnable.values() if "simulator" in test["simulators"]]
    in_verilator = [test for test in runnable.values() if "verilator" in test["simulators"]]
    builds = {build_key(test): test for test in in_verilator}

    build_times = {}
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        build_runs = {key: pool.submit(verilator_build, key, builds[key], out, root, build_timeout, jobs,
                                       COVERAGE_OPTIONS)
                      for key in build_order(builds, in_verilator)}
        long_runs = [test for test in simulator_order(in_simulator, timeout) if test["timeout"]]
        simulator_runs = {test["name"]: pool.submit(run_simulator, test, out, root, test["timeout"])
                          for test in long_runs}
        for test in in_simulator:
            if test["name"] not in simulator_runs:
                simulator_runs[test["name"]] = pool.submit(run_simulator, test, out, root, timeout)
        verilator_runs = {}
        keys = {future: key for key, future in build_runs.items()}
        for future in as_completed(keys):
            key = keys[future]
            problem, binary, seconds = future.result()
            build_times[key] = (builds[key]["file_list"], problem, seconds)
            for test in in_verilator:
                if build_key(test) != key:
                    continue
                if problem:
                    results[(test["name"], "verilator")] = (problem, 0.0, None)
                else:
                    verilator_runs[test["name"]] = pool.submit(run_verilator, test, binary, out, root,
                                                               test["timeout"] or timeout)
        for name, future in simulator_runs.items():
            results[(name, "simulator")] = future.result()
        for name, future in verilator_runs.items():
            results[(name, "verilator")] = future.result()
    return results, build_times


def write_results(path, results, build_times, seconds, processor):
    runs = [dict(name=name, simulator=simulator, problem=problem, seconds=round(run_seconds, 1), data=data)
            for (name, simulator), (problem, run_seconds, data) in sorted(results.items())]
    builds = [dict(key=key, file_list=file_list, problem=problem, seconds=round(build_seconds, 1))
              for key, (file_list, problem, build_seconds) in sorted(build_times.items())]
    path.write_text(json.dumps(dict(runs=runs, builds=builds, seconds=round(seconds, 1),
                                    processor=round(processor, 1)), indent=1) + "\n")


def read_results(path):
    """Give (results, build times, seconds, processor seconds) of a results file; raise ListError when it cannot be read."""
    try:
        data = json.loads(Path(path).read_text())
        results = {(run["name"], run["simulator"]): (run["problem"], run["seconds"], run["data"])
                   for run in data["runs"]}
        build_times = {build["key"]: (build["file_list"], build["problem"], build["seconds"])
                       for build in data["builds"]}
        return results, build_times, data["seconds"], data["processor"]
    except (OSError, ValueError, KeyError, TypeError) as error:
        raise ListError(f"cannot read the results of a test run in {path}: {error}")


# REPORT
# A test that the list runs in one simulator only is reported as not run
# in the other, so that no skip goes unseen. A test without a result fails.
def report(tests, known, results, build_times, seconds, processor, out):
    passed = failed = unexpected = 0
    where = {"simulator": "the simulator", "verilator": "Verilator"}
    for name, test in sorted(tests.items()):
        for simulator in SIMULATORS:
            if simulator not in test["simulators"]:
                only = " and ".join(where[other] for other in test["simulators"])
                print(f"{'-':5} {name:32} {simulator:9} {'':9}  not run: the test list runs it in {only} only")
                continue
            problem, run_seconds, _ = results.get((name, simulator), ("no result in this run", 0.0, None))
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
            print(f"{status:5} {name:32} {simulator:9} {run_seconds:7.1f} s  {detail}".rstrip())
    for key, (file_list, problem, build_seconds) in sorted(build_times.items()):
        print(f"Verilator model {key} ({file_list}) built in {build_seconds:.0f} s"
              f"{', ' + problem if problem else ''}")
    print(f"tests built and run in {seconds:.0f} s, {processor:.0f} s of processor time, logs in {out}")
    for simulator in SIMULATORS:
        only = [name for name, test in tests.items() if test["simulators"] == (simulator,)]
        if only:
            noun = "test runs" if len(only) == 1 else "tests run"
            print(f"{len(only)} {noun} in {where[simulator]} only: {' '.join(sorted(only))}")
    known_failures = failed - unexpected
    if known_failures:
        print(f"{known_failures} known failures, listed in the known-failing list")
    print(f"{passed} passed, {unexpected} failed")
    return 1 if unexpected else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--build-timeout", type=int, default=900)
    parser.add_argument("--report-only", action="store_true",
                        help="report the results that the last run wrote into --out, without running")
    args = parser.parse_args()

    root = Path.cwd()
    out = Path(args.out).resolve()
    try:
        tests = parse_tests(args.list)
        known = parse_known(args.known, tests)
    except (OSError, ListError) as error:
        sys.exit(f"run_tests: {error}")
    if not tests:
        sys.exit(f"run_tests: no tests in {args.list}")

    if args.report_only:
        try:
            results, build_times, seconds, processor = read_results(out / RESULTS)
        except ListError as error:
            sys.exit(f"run_tests: {error}")
        return report(tests, known, results, build_times, seconds, processor, out)

    if "SIM_RUN" not in os.environ:
        sys.exit("run_tests: SIM_RUN is not set, run through make")
    (out / "data").mkdir(parents=True, exist_ok=True)
    for old in [out / RESULTS] + list((out / "data").glob("*.dat")):
        old.unlink(missing_ok=True)
    shutil.rmtree(out / "verilator" / "runtime", ignore_errors=True)
    start = time.monotonic()
    results, build_times = run_all(tests, root, out, args.jobs, args.timeout, args.build_timeout)
    seconds = time.monotonic() - start
    write_results(out / RESULTS, results, build_times, seconds, PROCESSOR_SECONDS[0])
    return report(tests, known, results, build_times, seconds, PROCESSOR_SECONDS[0], out)


if __name__ == "__main__":
    sys.exit(main())
