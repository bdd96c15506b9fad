#!/usr/bin/env python3
import argparse
import fnmatch
import hashlib
import heapq
import json
import os
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from collections import defaultdict
from concurrent.futures import Future, as_completed
from pathlib import Path

PASS_MARK = "TEST PASSED"
SIMULATORS = ("simulator", "verilator")
RESULTS = "results.json"
# The control file leaves the testbenches, checkers and macro models out of
# line and branch coverage, which the report reads for the RTL only. A model
# named by --no-line-coverage counts cover points only.
COVERAGE_OPTIONS = ["--coverage-line", "--coverage-user", "dv/coverage.vlt"]
USER_COVERAGE_OPTIONS = ["--coverage-user", "dv/coverage.vlt"]

# TIERS
# A landing runs each test in the simulators that its landing= field names,
# and the full run in every simulator that its runs= field names. Without
# runs= a test runs in both, and without landing= it lands in every simulator
# it runs in.
TIERS = ("landing", "full")
RUNS_FIELD = "runs="
LANDING_FIELD = "landing="
TIMEOUT_FIELD = "timeout="
NO_SIMULATOR = "none"


class ListError(Exception):
    pass


def read_lines(path):
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if line:
            yield number, line


def parse_simulators(path, number, word, allow_none):
    value = word.split("=", 1)[1]
    if allow_none and value == NO_SIMULATOR:
        return ()
    names = value.split(",")
    unknown = [name for name in names if name not in SIMULATORS]
    if unknown or len(set(names)) != len(names):
        choices = " or ".join(SIMULATORS + ((NO_SIMULATOR,) if allow_none else ()))
        raise ListError(f"{path}:{number}: '{word}' must name {choices}, each once")
    return tuple(name for name in SIMULATORS if name in names)


def parse_tests(path):
    """Give the tests of a list: name, file list, top, optional runs=, landing= and timeout=, plusargs, seed."""
    tests = {}
    for number, line in read_lines(path):
        fields = line.split()
        if len(fields) < 4:
            raise ListError(f"{path}:{number}: expected name, file list, top, plusargs, seed")
        name, file_list, top, *middle, seed = fields
        options = {}
        while middle and not middle[0].startswith("+"):
            word = middle.pop(0)
            key = word.split("=", 1)[0] + "="
            if "=" not in word or key not in (RUNS_FIELD, LANDING_FIELD, TIMEOUT_FIELD):
                raise ListError(f"{path}:{number}: unknown field '{word}'")
            if key in options:
                raise ListError(f"{path}:{number}: {key} given twice")
            options[key] = word
        simulators = SIMULATORS
        if RUNS_FIELD in options:
            simulators = parse_simulators(path, number, options[RUNS_FIELD], False)
        landing = simulators
        if LANDING_FIELD in options:
            landing = parse_simulators(path, number, options[LANDING_FIELD], True)
            outside = [simulator for simulator in landing if simulator not in simulators]
            if outside:
                raise ListError(f"{path}:{number}: landing= names {outside[0]}, which runs= leaves out")
        timeout = None
        if TIMEOUT_FIELD in options:
            value = options[TIMEOUT_FIELD][len(TIMEOUT_FIELD):]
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
                           simulators=simulators, landing=landing, timeout=timeout)
    return tests


def tier_simulators(test, tier):
    """Simulators that a tier runs a test in."""
    return test["landing"] if tier == "landing" else test["simulators"]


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


def wait_counted(process, deadline, used):
    """Wait for a process until the deadline; give its exit code, or None past the deadline."""
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            with PROCESSOR_LOCK:
                PROCESSOR_SECONDS[0] += usage.ru_utime + usage.ru_stime
            used[0] += usage.ru_utime + usage.ru_stime
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode
        if deadline is not None and time.monotonic() > deadline:
            return None
        time.sleep(0.2)


def run_command(command, log_path, cwd, timeout, append=False, cpu_limit=None, used=None):
    """Run one command into a log; give (outcome, seconds), outcome None on a clean exit.

    The processor seconds of the command and its children are added to used[0].
    """
    used = [0.0] if used is None else used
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
        code = wait_counted(process, start + timeout, used)
        if code is None:
            os.killpg(process.pid, signal.SIGKILL)
            wait_counted(process, None, used)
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
    # The command lines that the log starts with do not count.
    output = [line for line in Path(log_path).read_text(errors="replace").splitlines() if not line.startswith("$ ")]
    if not any(PASS_MARK in line for line in output):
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


def reuse_runtime(model_dir, make, objects, out, log_path, root, timeout, jobs, used):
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
                                       append=True, cpu_limit=timeout, used=used)
        if outcome is None:
            cache.mkdir(parents=True, exist_ok=True)
            for name in objects:
                (cache / name).unlink(missing_ok=True)
                os.link(model_dir / name, cache / name)
        return outcome, seconds


def verilator_build(key, test, out, root, timeout, jobs, options=(), log_name=None):
    """Verilate and compile one model; give (problem, binary, seconds, processor seconds)."""
    used = [0.0]
    model_dir = out / "verilator" / key
    model_dir.mkdir(parents=True, exist_ok=True)
    log_path = out / (log_name or f"build_{key}.log")
    command = (["verilator"] + VERILATOR_OPTIONS + list(options)
               + ["-f", test["file_list"], "--top-module", test["top"], "-Mdir", str(model_dir)])
    outcome, seconds = run_command(command, log_path, root, WALL_FACTOR * timeout, cpu_limit=timeout, used=used)
    binary = model_dir / f"V{test['top']}"
    if outcome:
        return f"build {outcome}", binary, seconds, used[0]
    apart = write_opt_makefile(model_dir)
    with open(log_path, "a") as log:
        log.write(f"conversion took {seconds:.0f} s, {used[0]:.0f} s of processor time\n")
        log.write(f"compiled at {OPT_SLOW}: {' '.join(apart) or 'none'}\n")
    make = ["make", "-C", str(model_dir), "-f", f"V{test['top']}.mk", "-f", "opt.mk"]
    outcome, make_seconds = reuse_runtime(model_dir, make, runtime_objects(model_dir, f"V{test['top']}"), out,
                                          log_path, root, timeout, jobs, used)
    seconds += make_seconds
    if outcome:
        return f"build {outcome}", binary, seconds, used[0]
    command = make + ["-j", str(jobs), "-l", str(jobs)]
    outcome, make_seconds = run_command(command, log_path, root, max(1, WALL_FACTOR * timeout - int(seconds)),
                                        append=True, cpu_limit=timeout, used=used)
    seconds += make_seconds
    if outcome:
        return f"build {outcome}", binary, seconds, used[0]
    if not binary.is_file():
        return "build wrote no model", binary, seconds, used[0]
    with open(log_path, "a") as log:
        log.write(f"built in {seconds:.0f} s, {used[0]:.0f} s of processor time\n")
    return None, binary, seconds, used[0]


def run_simulator(test, out, root, timeout):
    log_path = out / f"{test['name']}.simulator.log"
    used = [0.0]
    outcome, seconds = run_command(fill(os.environ["SIM_RUN"], test), log_path, root, WALL_FACTOR * timeout,
                                   cpu_limit=timeout, used=used)
    return check_pass(outcome, log_path), seconds, None, used[0]


def run_verilator(test, binary, out, root, timeout):
    log_path = out / f"{test['name']}.verilator.log"
    data_path = out / "data" / f"{test['name']}.dat"
    # Registers start from random values here and from x in the simulator.
    command = [str(binary), f"+seed={test['seed']}", "+verilator+rand+reset+2",
               f"+verilator+coverage+file+{data_path}"]
    if test["seed"]:
        command.append(f"+verilator+seed+{test['seed']}")
    command += test["plusargs"]
    used = [0.0]
    outcome, seconds = run_command(command, log_path, root, WALL_FACTOR * timeout, cpu_limit=timeout, used=used)
    problem = check_pass(outcome, log_path)
    if problem is None and not data_path.is_file():
        problem = "no coverage data written"
    return problem, seconds, str(data_path) if problem is None else None, used[0]


# ORDER
# Every free job slot takes the highest-ranked job that can start, so the
# long jobs start first and the short ones fill in at the end. Model builds
# rank first, because every Verilator run waits for its model: the top-level
# models, whose conversion runs on one core, then the unit models. Among the
# top-level models the one that serves the fewest tests starts first. That
# is the full-size model, whose build and run are the longest chain of the
# test run, and which would otherwise end the run alone on one core. Unit
# models rank by the number of tests they serve. Runs rank by their
# time-out, and at equal time-outs a top-level test ranks above a unit test.
# A Verilator run can start once its model is built. Each build compiles
# with as many jobs as the run has, and none starts while the load is above
# that.
def run_rank(test, default_timeout):
    return (test["timeout"] or default_timeout, not test["file_list"].startswith("dv/unit/"))


class Scheduler:
    """A pool of job slots that always starts the highest-ranked job that is ready."""

    def __init__(self, slots):
        self.slots = slots
        self.ready = []
        self.running = 0
        self.count = 0
        self.condition = threading.Condition()
        self.threads = []

    def submit(self, rank, function, *args):
        """Queue a job; give a future that holds its result."""
        future = Future()
        with self.condition:
            self.count += 1
            heapq.heappush(self.ready, (tuple(-value for value in rank), self.count, future, function, args))
            self.condition.notify()
        return future

    def worker(self):
        while True:
            with self.condition:
                while not self.ready and not self.closed:
                    self.condition.wait()
                if not self.ready:
                    return
                _, _, future, function, args = heapq.heappop(self.ready)
            try:
                future.set_result(function(*args))
            except BaseException as error:  # reported by the caller of result()
                future.set_exception(error)

    def __enter__(self):
        self.closed = False
        self.threads = [threading.Thread(target=self.worker, daemon=True) for _ in range(self.slots)]
        for thread in self.threads:
            thread.start()
        return self

    def __exit__(self, *_):
        with self.condition:
            self.closed = True
            self.condition.notify_all()
        for thread in self.threads:
            thread.join()


def build_rank(key, tests):
    users = [test for test in tests if build_key(test) == key]
    top_level = not users[0]["file_list"].startswith("dv/unit/")
    return (float("inf"), top_level, -len(users) if top_level else len(users))


def run_all(tests, tier, root, out, jobs, timeout, build_timeout, no_line_coverage=()):
    """Build the Verilator models that the tier needs and run its tests; give results and build times."""
    results = {}
    runnable = {}
    for name, test in tests.items():
        problem = missing_inputs(test, root)
        if problem:
            for simulator in tier_simulators(test, tier):
                results[(name, simulator)] = (problem, 0.0, None, 0.0)
        else:
            runnable[name] = test
    in_simulator = [test for test in runnable.values() if "simulator" in tier_simulators(test, tier)]
    in_verilator = [test for test in runnable.values() if "verilator" in tier_simulators(test, tier)]
    builds = {build_key(test): test for test in in_verilator}

    build_times = {}
    with Scheduler(jobs) as pool:
        coverage = {key: "user" if builds[key]["file_list"] in no_line_coverage else "line" for key in builds}
        build_runs = {key: pool.submit(build_rank(key, in_verilator), verilator_build, key, builds[key], out, root,
                                       build_timeout, jobs,
                                       COVERAGE_OPTIONS if coverage[key] == "line" else USER_COVERAGE_OPTIONS)
                      for key in builds}
        simulator_runs = {test["name"]: pool.submit(run_rank(test, timeout), run_simulator, test, out, root,
                                                    test["timeout"] or timeout)
                          for test in in_simulator}
        verilator_runs = {}
        keys = {future: key for key, future in build_runs.items()}
        for future in as_completed(keys):
            key = keys[future]
            problem, binary, seconds, processor = future.result()
            build_times[key] = (builds[key]["file_list"], problem, seconds, processor, coverage[key])
            for test in in_verilator:
                if build_key(test) != key:
                    continue
                if problem:
                    results[(test["name"], "verilator")] = (problem, 0.0, None, 0.0)
                else:
                    verilator_runs[test["name"]] = pool.submit(run_rank(test, timeout), run_verilator, test, binary,
                                                               out, root, test["timeout"] or timeout)
        for name, future in simulator_runs.items():
            results[(name, "simulator")] = future.result()
        for name, future in verilator_runs.items():
            results[(name, "verilator")] = future.result()
    return results, build_times


def write_results(path, tier, selected, results, build_times, seconds, processor):
    runs = [dict(name=name, simulator=simulator, problem=problem, seconds=round(run_seconds, 1), data=data,
                 processor=round(run_processor, 1))
            for (name, simulator), (problem, run_seconds, data, run_processor) in sorted(results.items())]
    builds = [dict(key=key, file_list=file_list, problem=problem, seconds=round(build_seconds, 1),
                   processor=round(build_processor, 1), coverage=coverage)
              for key, (file_list, problem, build_seconds, build_processor, coverage) in sorted(build_times.items())]
    path.write_text(json.dumps(dict(tier=tier, selected=selected, runs=runs, builds=builds,
                                    seconds=round(seconds, 1), processor=round(processor, 1)), indent=1) + "\n")


def read_results(path, tier=None):
    """Give (results, build times, seconds, processor seconds, selected tests) of a results file.

    Raise ListError when it cannot be read, or when it holds another tier than the one asked for.
    """
    try:
        data = json.loads(Path(path).read_text())
        results = {(run["name"], run["simulator"]): (run["problem"], run["seconds"], run["data"], run["processor"])
                   for run in data["runs"]}
        build_times = {build["key"]: (build["file_list"], build["problem"], build["seconds"], build["processor"],
                                      build.get("coverage", "line"))
                       for build in data["builds"]}
        if tier is not None and data["tier"] != tier:
            raise ListError(f"{path} holds a run of tier {data['tier']}, not {tier}")
        return results, build_times, data["seconds"], data["processor"], data["selected"]
    except (OSError, ValueError, KeyError, TypeError) as error:
        raise ListError(f"cannot read the results of a test run in {path}: {error}")


# REPORT
# Every run that the list names is reported. A test that the list runs in one
# simulator only is reported as not run in the other, one left out of this
# tier as not run in this tier, and one left out by --only as not selected,
# so that no skip goes unseen. A selected test without a result fails.
def report(tests, tier, selected, known, results, build_times, seconds, processor, out):
    passed = failed = unexpected = 0
    skipped = defaultdict(int)
    where = {"simulator": "the simulator", "verilator": "Verilator"}
    for name, test in sorted(tests.items()):
        for simulator in SIMULATORS:
            if simulator not in test["simulators"]:
                only = " and ".join(where[other] for other in test["simulators"])
                reason = f"not run: the test list runs it in {only} only"
            elif simulator not in tier_simulators(test, tier):
                reason = "not run in this tier"
            elif selected is not None and name not in selected:
                reason = "not run: not selected"
            else:
                reason = None
            if reason:
                skipped[reason] += 1
                print(f"{'-':5} {name:32} {simulator:9} {'':20}  {reason}")
                continue
            problem, run_seconds, _, run_processor = results.get((name, simulator),
                                                                 ("no result in this run", 0.0, None, 0.0))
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
            print(f"{status:5} {name:32} {simulator:9} {run_seconds:7.1f} s {run_processor:7.1f} s  {detail}".rstrip())
    for key, (file_list, problem, build_seconds, build_processor, coverage) in sorted(build_times.items()):
        kind = "line, branch and cover points" if coverage == "line" else "cover points only"
        print(f"Verilator model {key} ({file_list}, {kind}) built in {build_seconds:.0f} s, "
              f"{build_processor:.0f} s of processor time{', ' + problem if problem else ''}")
    print(f"tier {tier}: tests built and run in {seconds:.0f} s, {processor:.0f} s of processor time, logs in {out}")
    for simulator in SIMULATORS:
        only = [name for name, test in tests.items() if test["simulators"] == (simulator,)]
        if only:
            noun = "test runs" if len(only) == 1 else "tests run"
            print(f"{len(only)} {noun} in {where[simulator]} only: {' '.join(sorted(only))}")
    for reason, count in sorted(skipped.items()):
        print(f"{count} {'run' if count == 1 else 'runs'} {reason}")
    known_failures = failed - unexpected
    if known_failures:
        print(f"{known_failures} known failures, listed in the known-failing list")
    print(f"{passed} passed, {unexpected} failed")
    return 1 if unexpected else 0


def select(tests, patterns):
    """Names of the tests that match any pattern; a pattern that matches none is an error."""
    chosen = set()
    for pattern in patterns:
        matched = {name for name in tests if fnmatch.fnmatchcase(name, pattern)}
        if not matched:
            raise ListError(f"no test in the list matches '{pattern}'")
        chosen |= matched
    return sorted(chosen)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--tier", choices=TIERS, required=True,
                        help="landing runs each test where its landing= field says, full where runs= says")
    parser.add_argument("--only", nargs="+", metavar="PATTERN",
                        help="run only the tests whose names match; the rest are reported as not selected")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--build-timeout", type=int, default=900)
    parser.add_argument("--no-line-coverage", action="append", default=[], metavar="FILE_LIST",
                        help="build the model of this file list with cover points but no line or branch coverage")
    parser.add_argument("--report-only", action="store_true",
                        help="report the results that the last run wrote into --out, without running")
    args = parser.parse_args()

    root = Path.cwd()
    out = Path(args.out).resolve()
    try:
        tests = parse_tests(args.list)
        known = parse_known(args.known, tests)
        selected = select(tests, args.only) if args.only else None
    except (OSError, ListError) as error:
        sys.exit(f"run_tests: {error}")
    if not tests:
        sys.exit(f"run_tests: no tests in {args.list}")

    if args.report_only:
        try:
            results, build_times, seconds, processor, selected = read_results(out / RESULTS, args.tier)
        except ListError as error:
            sys.exit(f"run_tests: {error}")
        return report(tests, args.tier, selected, known, results, build_times, seconds, processor, out)

    if "SIM_RUN" not in os.environ:
        sys.exit("run_tests: SIM_RUN is not set, run through make")
    (out / "data").mkdir(parents=True, exist_ok=True)
    for old in [out / RESULTS] + list((out / "data").glob("*.dat")):
        old.unlink(missing_ok=True)
    shutil.rmtree(out / "verilator" / "runtime", ignore_errors=True)
    chosen = {name: test for name, test in tests.items() if selected is None or name in selected}
    start = time.monotonic()
    results, build_times = run_all(chosen, args.tier, root, out, args.jobs, args.timeout, args.build_timeout,
                                   args.no_line_coverage)
    seconds = time.monotonic() - start
    write_results(out / RESULTS, args.tier, selected, results, build_times, seconds, PROCESSOR_SECONDS[0])
    return report(tests, args.tier, selected, known, results, build_times, seconds, PROCESSOR_SECONDS[0], out)


if __name__ == "__main__":
    sys.exit(main())
