#!/usr/bin/env python3
import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict
from pathlib import Path

from run_tests import (RESULTS, SIMULATORS, TIERS, ListError, parse_tests, read_lines, read_results, run_command,
                       tier_simulators)

KINDS = ("line", "branch")
COVER_LINE = re.compile(r"^COVER (\S+) (\d+)$")
COVER_END = re.compile(r"^COVER END (\d+)$")
ARRAY_BIN = re.compile(r"^(.*)\[(\d+)\]$")


def parse_exclusions(path):
    """Give (pattern, first, last, point, texts, reason) rows.

    A row that names lines carries the text of its first line, and of its last line when it names a range, so
    that a row left behind by an edit of its file is found. It can name one kind of point on those lines (the
    comment of the point in the coverage data, such as else or cond_then), and takes every point without it.
    """
    rows = []
    for number, line in read_lines(path):
        fields = line.split(None, 1)
        if len(fields) < 2:
            raise ListError(f"{path}:{number}: expected a file pattern, optional lines and a reason")
        spec, rest = fields
        pattern, _, lines = spec.partition(":")
        lines, _, point = lines.partition("/")
        first, last = 0, sys.maxsize
        texts = []
        if lines:
            low, _, high = lines.partition("-")
            if not low.isdigit() or (high and not high.isdigit()):
                raise ListError(f"{path}:{number}: bad line range '{lines}'")
            first, last = int(low), int(high or low)
            for _ in range(1 if first == last else 2):
                text, rest = quoted(rest)
                if text is None:
                    raise ListError(f"{path}:{number}: expected the text of line "
                                    f"{first if not texts else last} in double quotes")
                texts.append(text)
        if not rest.strip():
            raise ListError(f"{path}:{number}: expected a reason")
        if point and not lines:
            raise ListError(f"{path}:{number}: a point kind needs a line")
        rows.append((pattern, first, last, point, texts, rest.strip()))
    return rows


def quoted(text):
    """Split a leading double-quoted string off a text; give (string or None, rest)."""
    text = text.lstrip()
    if not text.startswith('"') or '"' not in text[1:]:
        return None, text
    end = text.index('"', 1)
    return text[1:end], text[end + 1:]


def normal(text):
    return " ".join(text.split())


def exclusion_problems(rows, root, measured, in_data):
    """Rows whose file is gone, or whose lines no longer read as the row says."""
    problems = []
    for pattern, first, last, point, texts, _ in rows:
        files = sorted({file for file in measured | in_data if fnmatch.fnmatch(file, pattern)})
        where = pattern
        if texts:
            where += f":{first}" + (f"-{last}" if last != first else "") + (f"/{point}" if point else "")
        if not files:
            problems.append(f"exclusion {where} matches no measured file")
            continue
        if not texts:
            continue
        if len(files) > 1:
            problems.append(f"exclusion {where} names lines in {len(files)} files")
            continue
        source = (root / files[0]).read_text(errors="replace").splitlines()
        for number, text in zip((first, last), texts):
            found = source[number - 1] if number <= len(source) else None
            if found is None or normal(found) != normal(text):
                problems.append(f"exclusion {where}: line {number} reads '{normal(found or '')}', "
                                f"the exclusion was written for '{normal(text)}'")
    return problems


def excluded(rows, file, line, comment=""):
    return any(fnmatch.fnmatch(file, pattern) and first <= line <= last and point in ("", comment)
               for pattern, first, last, point, _, _ in rows)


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


def fields_of(body):
    return dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)


def user_name(fields):
    """Cover group bin or cover property of a user point, with its instance."""
    return fields.get("h") or f"{fields.get('f', '?')}:{fields.get('l', '?')} {fields.get('o', '')}"


def read_points(path):
    """Line and branch points keyed without the hierarchy, and user points keyed by name."""
    points = defaultdict(int)
    user = defaultdict(int)
    for number, raw in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if not raw.startswith("C '"):
            continue
        body, _, count = raw[3:].rpartition("' ")
        if not count.strip().isdigit():
            raise ListError(f"{path}:{number}: cannot parse coverage line")
        fields = fields_of(body)
        # Specialised copies of a module share their source points, so the
        # hierarchy and page are left out of the key for lines and branches.
        if fields.get("t") in KINDS:
            key = (os.path.normpath(fields["f"]), int(fields["l"]), fields.get("n", ""), fields["t"],
                   fields.get("o", ""))
            points[key] += int(count)
        else:
            user[user_name(fields)] += int(count)
    return points, user


def read_cover_lines(path):
    """Cover bins that a run's log names, with their counts; None when it names none."""
    counts = {}
    lines = 0
    ended = False
    for number, raw in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if not raw.startswith("COVER "):
            continue
        end = COVER_END.match(raw)
        if end:
            if int(end.group(1)) != lines:
                raise ListError(f"{path}:{number}: {lines} cover lines before an end line that says "
                                f"{end.group(1)}")
            ended = True
            continue
        match = COVER_LINE.match(raw)
        if not match or ended:
            raise ListError(f"{path}:{number}: cannot parse cover line '{raw}'")
        counts[match.group(1)] = counts.get(match.group(1), 0) + int(match.group(2))
        lines += 1
    if lines and not ended:
        raise ListError(f"{path}: cover lines without an end line")
    return counts if ended else None


def group_of(name):
    return name.split(".", 1)[0]


def disagreement(printed, counted):
    """First bin of the printed groups where a log and the Verilator data of one run differ."""
    groups = {group_of(name) for name in printed}
    names = set(printed) | {name for name in counted if group_of(name) in groups}
    for name in sorted(names):
        if printed.get(name, 0) != counted.get(name, 0):
            return f"{name} printed {printed.get(name, 0)}, counted {counted.get(name, 0)}"
    return None


def parse_waivers(path):
    waivers = {}
    for number, line in read_lines(path):
        fields = line.split(None, 1)
        if len(fields) < 2:
            raise ListError(f"{path}:{number}: expected a cover point and a reason")
        waivers[fields[0]] = fields[1]
    return waivers


def waiver_of(waivers, name):
    return next((pattern for pattern in waivers if fnmatch.fnmatchcase(name, pattern.replace("[", "[[]"))), None)


def beyond_worst(user, patterns):
    """Bins of the up-to-worst points that lie above the highest bin any run hit."""
    beyond = set()
    for pattern in patterns:
        bins = defaultdict(dict)
        for name, count in user.items():
            match = ARRAY_BIN.match(name)
            if match and fnmatch.fnmatchcase(match.group(1), pattern):
                bins[match.group(1)][int(match.group(2))] = (name, count)
        for point in bins.values():
            worst = max([index for index, (_, count) in point.items() if count > 0], default=0)
            beyond |= {name for index, (name, _) in point.items() if index > worst}
    return beyond


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--results", required=True, help="output folder of the test run")
    parser.add_argument("--tier", choices=TIERS, required=True, help="tier of the test run, whose runs count")
    parser.add_argument("--rtl", required=True, nargs="+",
                        help="RTL file lists of the builds, the union of whose files is measured")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--waivers", required=True, help="cover points that no run needs to hit")
    parser.add_argument("--up-to-worst", action="append", default=[],
                        help="array bins of this cover point are needed up to the highest one hit")
    parser.add_argument("--out", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()

    root = Path.cwd()
    out = Path(args.out).resolve()
    runs_dir = Path(args.results).resolve()
    out.mkdir(parents=True, exist_ok=True)
    try:
        tests = parse_tests(args.list)
        exclusions = parse_exclusions(args.exclusions)
        waivers = parse_waivers(args.waivers)
        measured = {os.path.normpath(file) for rtl in args.rtl for file in rtl_files(rtl)}
        results, _, _, _, selected = read_results(runs_dir / RESULTS, args.tier)
    except (OSError, ListError) as error:
        sys.exit(f"coverage: {error}")
    if not tests:
        sys.exit(f"coverage: no tests in {args.list}")

    # RUNS
    # Every run of the tier counts: Verilator runs through their coverage
    # data, and every run through the cover lines its log prints. A run of
    # a selection of tests is not a run of the tier.
    problems = {}
    if selected is not None:
        problems["selection"] = f"the test run ran {len(selected)} selected tests, not the whole tier"
    data_files = defaultdict(list)
    printed = {}
    for name, test in tests.items():
        for simulator in SIMULATORS:
            if simulator not in tier_simulators(test, args.tier):
                continue
            run = f"{name} in {simulator}"
            if (name, simulator) not in results:
                problems[run] = "no result in the test run"
                continue
            problem, _, data, _ = results[(name, simulator)]
            if problem:
                problems[run] = problem
                continue
            try:
                printed[(name, simulator)] = read_cover_lines(runs_dir / f"{name}.{simulator}.log")
            except (OSError, ListError) as error:
                problems[run] = str(error)
                continue
            if simulator == "verilator":
                data_files[test["file_list"]].append(Path(data))
    verilator_runs = sum(len(files) for files in data_files.values())

    # CROSS-CHECK
    # A Verilator run whose log prints cover lines must print exactly the
    # counts of its own data, which holds the simulator's cover lines to the
    # bins that Verilator names.
    for name, test in tests.items():
        lines = printed.get((name, "verilator"))
        if lines is None:
            continue
        try:
            _, counted = read_points(runs_dir / "data" / f"{name}.dat")
        except (OSError, ListError) as error:
            problems[f"{name} in verilator"] = str(error)
            continue
        differ = disagreement(lines, counted)
        if differ:
            problems[f"{name} in verilator"] = f"cover lines disagree with the coverage data: {differ}"

    # MERGE
    # The runs of each model are merged on their own, for the figures of
    # each build, and the builds together for the report. Points are keyed
    # without the hierarchy, so a line or branch counts as hit when any run
    # of any build hits it.
    def merge(files, name):
        merged = out / f"{name}.dat"
        merged.unlink(missing_ok=True)
        command = ["verilator_coverage", "--write", str(merged)] + [str(path) for path in files]
        outcome, _ = run_command(command, out / f"{name}.log", root, args.timeout)
        if outcome or not merged.is_file():
            problems[f"merge of {name}"] = outcome or "no merged data"
            return None
        return merged

    for old in out.glob("*.dat"):
        old.unlink()
    build_data = {}
    for file_list, files in sorted(data_files.items()):
        build_data[file_list] = merge(files, "build_" + Path(file_list).with_suffix("").as_posix().replace("/", "_"))
    merged = None
    if not data_files:
        problems["merge"] = "no Verilator run passed, so there is no coverage data"
    elif all(build_data.values()):
        merged = merge(build_data.values(), "merged")
    if merged:
        command = ["verilator_coverage", "--annotate", str(out / "annotated"), str(merged)]
        outcome, _ = run_command(command, out / "annotate.log", root, args.timeout)
        if outcome:
            problems["annotate"] = outcome

    # SUMMARY
    def tally(points):
        """Hit and total points of each measured file and kind, and the excluded points that were hit."""
        counts = defaultdict(lambda: defaultdict(lambda: [0, 0]))
        dropped = []
        for (file, line, column, kind, comment), count in sorted(points.items()):
            if file not in measured:
                continue
            if excluded(exclusions, file, line, comment):
                dropped.append((file, line, kind, comment, count))
                continue
            counts[file][kind][0] += count > 0
            counts[file][kind][1] += 1
        return counts, dropped

    totals = {}
    user = {}
    dropped = []
    in_data = set()
    build_lines = []
    for file_list, data in build_data.items():
        if not data:
            continue
        try:
            build_totals, _ = tally(read_points(data)[0])
        except ListError as error:
            sys.exit(f"coverage: {error}")
        cells = []
        for kind in KINDS:
            hit = sum(build_totals[file][kind][0] for file in build_totals)
            total = sum(build_totals[file][kind][1] for file in build_totals)
            cells.append(f"{kind} {hit}/{total} {percent(hit, total):.1f}%")
        build_lines.append(f"build {file_list}: {len(data_files[file_list])} runs, {', '.join(cells)}")
    if merged:
        try:
            points, user = read_points(merged)
        except ListError as error:
            sys.exit(f"coverage: {error}")
        in_data = {file for file, *_ in points}
        totals, dropped = tally(points)
    from_logs = defaultdict(int)
    for (name, simulator), lines in sorted(printed.items()):
        if simulator == "simulator" and lines:
            for bin_name, count in lines.items():
                from_logs[bin_name] += count
    unknown = sorted(name for name in from_logs if name not in user)
    for name, count in from_logs.items():
        if name in user:
            user[name] += count

    unmeasured = [file for file in sorted(measured) if file not in totals and not excluded(exclusions, file, 0)]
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
    lines.append(f"points excluded: {len(dropped)}")
    lines += build_lines

    beyond = beyond_worst(user, args.up_to_worst)
    needed = {name: count for name, count in user.items() if name not in beyond}
    hit = sorted(name for name, count in needed.items() if count > 0)
    simulator_only = sorted(name for name in hit if from_logs.get(name) == needed[name])
    missed = sorted(name for name, count in needed.items() if count == 0)
    waived = [name for name in missed if waiver_of(waivers, name)]
    unwaived = [name for name in missed if not waiver_of(waivers, name)]
    lines.append(f"testbench cover points hit: {len(hit)} of {len(needed)}, "
                 f"{len(simulator_only)} of them in simulator runs only")
    lines += [f"  hit in simulator runs only: {name}" for name in simulator_only]
    lines += [f"  waived: {name} ({waivers[waiver_of(waivers, name)]})" for name in waived]
    for point in sorted({ARRAY_BIN.match(name).group(1) for name in beyond}):
        count = sum(1 for name in beyond if name.startswith(point + "["))
        lines.append(f"  {point}: {count} bins above the largest count reached, not needed")
    lines += [f"  waived but hit, the waiver can go: {name}" for name in hit if waiver_of(waivers, name)]
    stale = sorted(pattern for pattern in waivers if not any(waiver_of({pattern: ""}, name) for name in user))
    lines.append(f"tier {args.tier}, Verilator runs passed: {verilator_runs}, simulator runs read for cover lines: "
                 f"{sum(1 for (_, simulator), found in printed.items() if simulator == 'simulator' and found)}")

    failures = [f"run {name}: {problem}" for name, problem in sorted(problems.items())]
    failures += [f"{file} has no coverage data" for file in unmeasured]
    if merged:
        failures += exclusion_problems(exclusions, root, measured, in_data)
    failures += [f"excluded {kind} point {file}:{line} {comment} was hit {count} times, so it can run"
                 for file, line, kind, comment, count in dropped if count > 0]
    failures += [f"cover point not hit by any run: {name}" for name in unwaived]
    failures += [f"cover line names no cover point of the Verilator data: {name}" for name in unknown]
    failures += [f"waiver names no cover point: {pattern}" for pattern in stale if merged]
    for kind in KINDS:
        got, total = grand[kind]
        if percent(got, total) < args.min:
            failures.append(f"{kind} coverage {percent(got, total):.1f}% is below {args.min:g}%")
    lines += ["FAIL " + failure for failure in failures] or ["PASS"]

    summary = out / "summary.txt"
    summary.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    print(f"summary in {summary}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
