#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from run_tests import WALL_FACTOR, ListError, check_pass, fill, parse_tests, read_lines, run_command  # noqa: E402
from draw import read_table  # noqa: E402

SKIP_NAMES = {".git", "build", "obj_dir", "__pycache__"}
MAX_WAIVERS = 2


def copy_tree(root, folder, out):
    def ignore(directory, names):
        return [name for name in names
                if name in SKIP_NAMES or Path(directory, name).resolve() == out]
    shutil.copytree(root, folder, ignore=ignore)


# Time-outs count processor seconds, as in the test runner, so that a run
# beside the test run on two cores is not cut short by the wait for a core.
def run_test(test, folder, log_stem, timeout):
    """Give (result, processor seconds): killed, survived, or a reason the row was not decided."""
    used = [0.0]
    outcome, _ = run_command(fill(os.environ["SIM_CHECK"], test), Path(f"{log_stem}.check.log"),
                             folder, WALL_FACTOR * timeout, cpu_limit=timeout, used=used)
    if outcome:
        return f"build error ({outcome})", used[0]
    log_path = Path(f"{log_stem}.log")
    outcome, _ = run_command(fill(os.environ["SIM_RUN"], test), log_path, folder, WALL_FACTOR * timeout,
                             cpu_limit=timeout, used=used)
    if outcome and outcome.startswith("timeout"):
        return outcome, used[0]
    return ("killed" if check_pass(outcome, log_path) else "survived"), used[0]


# A line moved by edits above it is still the drawn line, as long as its text
# occurs exactly once in the file. Otherwise the row is reported as gone.
def find_line(lines, index, text):
    if index < len(lines) and lines[index].rstrip("\n") == text:
        return index
    found = [number for number, line in enumerate(lines) if line.rstrip("\n") == text]
    return found[0] if len(found) == 1 else None


def run_mutant(row, tests, baseline, root, out, timeout):
    if not row["test"]:
        return "no test assigned", 0.0, None
    if row["test"] not in tests:
        return f"test {row['test']} not in the list", 0.0, None
    if baseline[row["test"]] != "passes":
        return f"test fails unmutated ({baseline[row['test']]})", 0.0, None

    source = root / row["file"]
    lines = source.read_text().splitlines(keepends=True) if source.exists() else []
    index = find_line(lines, int(row["line"]) - 1, row["old"])
    if index is None:
        return "line gone", 0.0, None

    folder = out / row["id"]
    shutil.rmtree(folder, ignore_errors=True)
    copy_tree(root, folder, out)
    lines[index] = row["new"] + "\n"
    (folder / row["file"]).write_text("".join(lines))
    result, seconds = run_test(tests[row["test"]], folder, out / f"{row['id']}", timeout)
    return result, seconds, index + 1


def read_waivers(path, rows):
    waivers = {}
    ids = {row["id"] for row in rows}
    if not Path(path).is_file():
        sys.exit(f"mutants: no waiver list {path}")
    for number, line in read_lines(path):
        fields = line.split(None, 1)
        if len(fields) < 2:
            sys.exit(f"mutants: {path}:{number}: expected a row id and a reason")
        if fields[0] not in ids:
            sys.exit(f"mutants: {path}:{number}: {fields[0]} is not in the table")
        waivers[fields[0]] = fields[1]
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"mutants: {len(waivers)} rows waived in {path}, at most {MAX_WAIVERS} may be")
    return waivers


def read_equivalents(path, rows):
    jobs = {}
    ids = {row["id"] for row in rows}
    if not Path(path).is_file():
        sys.exit(f"mutants: no equivalence list {path}")
    for number, line in read_lines(path):
        fields = line.split(None, 2)
        if len(fields) < 3:
            sys.exit(f"mutants: {path}:{number}: expected a row id, a proof job and a reason")
        if fields[0] not in ids:
            sys.exit(f"mutants: {path}:{number}: {fields[0]} is not in the table")
        if not Path(fields[1]).is_file():
            sys.exit(f"mutants: {path}:{number}: no proof job {fields[1]}")
        jobs[fields[0]] = fields[1]
    return jobs


# EQUIVALENCE PROOF
# The job reads gold.sv, the design's module renamed with _gold, and gate.sv,
# the mutated module renamed with _gate. Its other files are named from the
# repository root. Only a finished proof counts.
def prove_equivalent(row, job, root, out, timeout):
    folder = out / f"{row['id']}_equiv"
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    module = Path(row["file"]).stem
    header = re.compile(rf"^module {module}\b", re.MULTILINE)
    for name, source in (("gold", root / row["file"]), ("gate", out / row["id"] / row["file"])):
        text, count = header.subn(f"module {module}_{name}", source.read_text())
        if count != 1:
            return f"proof not run (module {module} not found once in {name})"
        (folder / f"{name}.sv").write_text(text)
    lines = []
    in_files = False
    for raw in (root / job).read_text().splitlines():
        stripped = raw.strip()
        if stripped.startswith("["):
            in_files = stripped == "[files]"
        elif in_files and stripped and not stripped.startswith("#"):
            raw = str(root / stripped)
        lines.append(raw)
    if not any(line.strip() == "[files]" for line in lines):
        lines.append("[files]")
    lines += [f"gold.sv {folder / 'gold.sv'}", f"gate.sv {folder / 'gate.sv'}"]
    (folder / "job.sby").write_text("\n".join(lines) + "\n")
    outcome, _ = run_command(["sby", "-f", "job.sby"], folder / "sby.log", folder, timeout)
    return "proof failed or undecided" if outcome else "equivalent"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--list", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--waivers", help="rows that may survive, each with a reason")
    parser.add_argument("--equivalent", help="rows proved equivalent, each with its proof job")
    parser.add_argument("--proof-timeout", type=int, default=900)
    args = parser.parse_args()

    for variable in ("SIM_RUN", "SIM_CHECK"):
        if variable not in os.environ:
            sys.exit(f"mutants: {variable} is not set, run through make")
    root = Path.cwd()
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    try:
        tests = parse_tests(args.list)
    except (OSError, ListError) as error:
        sys.exit(f"mutants: {error}")
    if not Path(args.table).is_file():
        sys.exit(f"mutants: no table {args.table}, draw it first")
    rows = read_table(args.table)
    if not rows:
        sys.exit(f"mutants: no rows in {args.table}")
    waivers = read_waivers(args.waivers, rows) if args.waivers else {}
    proofs = read_equivalents(args.equivalent, rows) if args.equivalent else {}

    # BASELINE
    # Every test used by a row must pass on the unmutated tree first.
    used = sorted({row["test"] for row in rows if row["test"] in tests})
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {name: pool.submit(run_test, tests[name], root, out / f"baseline_{name}", args.timeout)
                   for name in used}
        baseline = {name: future.result()[0] for name, future in futures.items()}
        baseline = {name: {"survived": "passes", "killed": "fails"}.get(result, result)
                    for name, result in baseline.items()}
        futures = [pool.submit(run_mutant, row, tests, baseline, root, out, args.timeout) for row in rows]
        results = [future.result() for future in futures]

        # A survivor with a proof job is proved equal to the design or stays a survivor.
        futures = {row["id"]: pool.submit(prove_equivalent, row, proofs[row["id"]], root, out,
                                          args.proof_timeout)
                   for row, (result, _, _) in zip(rows, results)
                   if result == "survived" and row["id"] in proofs}
        proved = {name: future.result() for name, future in futures.items()}

    def settle(row, result):
        if result != "survived":
            return result
        if proved.get(row["id"]) == "equivalent":
            return "survived, equivalent"
        if row["id"] in proved:
            return f"survived, {proved[row['id']]}"
        # Only a survivor can be waived. A waived row that is killed keeps its kill.
        return "survived, waived" if row["id"] in waivers else result

    results = [(settle(row, result), seconds, line) for row, (result, seconds, line) in zip(rows, results)]

    # REPORT
    print(f"{'id':5} {'unit':18} {'class':8} {'line':14} {'test':24} {'result':24} processor seconds")
    for row, (result, seconds, line) in zip(rows, results):
        where = row["line"] if line is None or str(line) == row["line"] else f"{line} (was {row['line']})"
        print(f"{row['id']:5} {row['unit']:18} {row['class']:8} {where:14} {row['test'] or '-':24} "
              f"{result:24} {seconds:.1f}")
    killed = sum(result == "killed" for result, _, _ in results)
    waived = sum(result == "survived, waived" for result, _, _ in results)
    equivalent = sum(result == "survived, equivalent" for result, _, _ in results)
    survived = sum(result.startswith("survived") for result, _, _ in results) - waived - equivalent
    undecided = len(results) - killed - waived - equivalent - survived
    print(f"{killed} killed, {equivalent} proved equivalent, {waived} waived, {survived} survived, "
          f"{undecided} not decided")
    return 0 if killed + waived + equivalent == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
