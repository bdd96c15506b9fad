#!/usr/bin/env python3
import argparse
import fnmatch
import os
import sys
from collections import defaultdict
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from run_tests import (ListError, build_key, check_pass, missing_inputs, parse_tests, read_lines, run_command,
                       verilator_build)

KINDS = ("line", "branch")


def parse_exclusions(path):
    """Give (pattern, first, last, reason) rows; a row without a reason is an error."""
    rows = []
    for number, line in read_lines(path):
        fields = line.split(None, 1)
        if len(fields) < 2:
            raise ListError(f"{path}:{number}: expected a file pattern, optional lines and a reason")
        spec, reason = fields
        pattern, _, lines = spec.partition(":")
        first, last = 0, sys.maxsize
        if lines:
            low, _, high = lines.partition("-")
            if not low.isdigit() or (high and not high.isdigit()):
                raise ListError(f"{path}:{number}: bad line range '{lines}'")
            first, last = int(low), int(high or low)
        rows.append((pattern, first, last, reason))
    return rows


def excluded(rows, file, line):
    return any(fnmatch.fnmatch(file, pattern) and first <= line <= last
               for pattern, first, last, _ in rows)


def rtl_files(list_path):
    """Source files of an RTL file list, following nested -f lists."""
    files = []
    for _, line in read_lines(list_path):
        words = line.split()
        if words[0] == "-f" and len(words) == 2:
            files += rtl_files(words[1])
        elif not words[0].startswith(("+", "-")):
            files.append(words[0])
    return files


def read_points(path):
    """Coverage points of a merged Verilator data file, keyed without the hierarchy."""
    points = defaultdict(int)
    for number, raw in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if not raw.startswith("C '"):
            continue
        body, _, count = raw[3:].rpartition("' ")
        if not count.strip().isdigit():
            raise ListError(f"{path}:{number}: cannot parse coverage line")
        fields = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
        # Specialised copies of a module share their source points, so the
        # hierarchy and page are left out of the key for lines and branches.
        kind = fields.get("t") if fields.get("t") in KINDS else "user"
        detail = fields.get("o", "")
        if kind == "user":
            detail = body
        key = (os.path.normpath(fields["f"]), int(fields["l"]), fields.get("n", ""), kind, detail)
        points[key] += int(count)
    return points


def user_name(body):
    """Cover group bin or cover property of a user point, with its instance."""
    fields = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
    return fields.get("h") or f"{fields.get('f', '?')}:{fields.get('l', '?')} {fields.get('o', '')}"


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def build(key, test, out, root, timeout, jobs):
    problem, binary, _ = verilator_build(key, test, out, root, timeout, jobs,
                                         options=["--coverage-line", "--coverage-user"])
    return problem, binary


def run(test, binary, out, root, timeout):
    log_path = out / f"{test['name']}.log"
    data_path = out / "data" / f"{test['name']}.dat"
    command = [str(binary), f"+seed={test['seed']}", "+verilator+rand+reset+2",
               f"+verilator+coverage+file+{data_path}"]
    if test["seed"]:
        command.append(f"+verilator+seed+{test['seed']}")
    command += test["plusargs"]
    outcome, seconds = run_command(command, log_path, root, timeout)
    problem = check_pass(outcome, log_path)
    if problem is None and not data_path.is_file():
        problem = "no coverage data written"
    return problem, data_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--rtl", required=True, help="RTL file list whose files are measured")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--skip-file-list", action="append", default=[],
                        help="tests on this file list are left out and named in the summary")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--build-timeout", type=int, default=900)
    args = parser.parse_args()

    root = Path.cwd()
    out = Path(args.out).resolve()
    (out / "data").mkdir(parents=True, exist_ok=True)
    for old in (out / "data").glob("*.dat"):
        old.unlink()
    try:
        tests = parse_tests(args.list)
        exclusions = parse_exclusions(args.exclusions)
        measured = [os.path.normpath(file) for file in rtl_files(args.rtl)]
    except (OSError, ListError) as error:
        sys.exit(f"coverage: {error}")
    if not tests:
        sys.exit(f"coverage: no tests in {args.list}")

    # BUILD AND RUN
    problems = {}
    runnable = {}
    not_run = sorted(name for name, test in tests.items() if "verilator" not in test["simulators"])
    skipped = sorted(name for name, test in tests.items()
                     if test["file_list"] in args.skip_file_list and name not in not_run)
    for name, test in tests.items():
        if name in not_run or name in skipped:
            continue
        problem = missing_inputs(test, root)
        if problem:
            problems[name] = problem
        else:
            runnable[name] = test
    builds = {build_key(test): test for test in runnable.values()}
    data_files = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        build_runs = {key: pool.submit(build, key, test, out, root, args.build_timeout, args.jobs)
                      for key, test in builds.items()}
        runs = {}
        for name, test in runnable.items():
            problem, binary = build_runs[build_key(test)].result()
            if problem:
                problems[name] = problem
            else:
                runs[name] = pool.submit(run, test, binary, out, root, args.timeout)
        for name, future in runs.items():
            problem, data_path = future.result()
            if problem:
                problems[name] = problem
            else:
                data_files.append(data_path)

    # MERGE
    merged = out / "merged.dat"
    if merged.exists():
        merged.unlink()
    if data_files:
        command = ["verilator_coverage", "--write", str(merged)] + [str(path) for path in data_files]
        outcome, _ = run_command(command, out / "merge.log", root, args.timeout)
        if outcome or not merged.is_file():
            problems["merge"] = outcome or "no merged data"
        else:
            command = ["verilator_coverage", "--annotate", str(out / "annotated"), str(merged)]
            run_command(command, out / "annotate.log", root, args.timeout)

    # SUMMARY
    totals = defaultdict(lambda: defaultdict(lambda: [0, 0]))
    user = [0, 0]
    user_missed = []
    dropped = 0
    if merged.is_file():
        try:
            points = read_points(merged)
        except ListError as error:
            sys.exit(f"coverage: {error}")
        for (file, line, _, kind, detail), count in points.items():
            if kind == "user":
                user[0] += count > 0
                user[1] += 1
                if count == 0:
                    user_missed.append(user_name(detail))
                continue
            if not file.startswith("rtl" + os.sep):
                continue
            if excluded(exclusions, file, line):
                dropped += 1
                continue
            totals[file][kind][0] += count > 0
            totals[file][kind][1] += 1

    unmeasured = [file for file in measured if file not in totals and not excluded(exclusions, file, 0)]
    lines = [f"{'file':40} {'line':>18} {'branch':>18}"]
    grand = {kind: [0, 0] for kind in KINDS}
    for file in sorted(totals):
        cells = []
        for kind in KINDS:
            hit, total = totals[file][kind]
            grand[kind][0] += hit
            grand[kind][1] += total
            cells.append(f"{hit:5}/{total:<5} {percent(hit, total):5.1f}%" if total else f"{'-':>18}")
        lines.append(f"{file:40} {cells[0]:>18} {cells[1]:>18}")
    for file in unmeasured:
        lines.append(f"{file:40} {'not measured':>18} {'not measured':>18}")
    cells = [f"{hit:5}/{total:<5} {percent(hit, total):5.1f}%" for hit, total in grand.values()]
    lines.append(f"{'total':40} {cells[0]:>18} {cells[1]:>18}")
    lines.append(f"points excluded: {dropped}")
    lines.append(f"testbench cover points hit: {user[0]} of {user[1]}")
    lines += [f"  not hit: {name}" for name in sorted(user_missed)]
    lines.append(f"runs passed: {len(data_files)} of {len(tests) - len(not_run) - len(skipped)}")
    if not_run:
        lines.append(f"not run, the test list keeps them out of Verilator: {' '.join(not_run)}")
    if skipped:
        lines.append(f"not run, their file list is left out of coverage "
                     f"({' '.join(args.skip_file_list)}): {' '.join(skipped)}")

    failures = [f"run {name}: {problem}" for name, problem in sorted(problems.items())]
    failures += [f"{file} has no coverage data" for file in unmeasured]
    for kind in KINDS:
        hit, total = grand[kind]
        if percent(hit, total) < args.min:
            failures.append(f"{kind} coverage {percent(hit, total):.1f}% is below {args.min:g}%")
    lines += ["FAIL " + failure for failure in failures] or ["PASS"]

    summary = out / "summary.txt"
    summary.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    print(f"summary in {summary}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
