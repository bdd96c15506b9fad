#!/usr/bin/env python3
import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

COLUMNS = ["id", "file", "line", "old", "new", "unit", "class", "test"]
SEED = "esens-acl mutants"
NOTE = "# Deliberate test bugs. Each row is applied to a copy of the tree, never to the tree itself."
CONTROL = re.compile(r"\b(if|case)\b|state|valid|ready|enable|grant|adv", re.IGNORECASE)
SKIP = re.compile(r"^\s*(module|import|input|output|inout|parameter|localparam|typedef|function|"
                  r"for\b|generate|endmodule|`)|\bassert\b|\bassume\b|\bcover\b|\$|\brst_n\b")


# EXPRESSION REGION
# Faults only touch the condition of an if or the right side of an assignment,
# so the nonblocking '<=' itself is never taken for a comparison.
def region(code):
    match = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)(\(.*)$", code)
    if match:
        return match.end(1), True
    match = re.match(r"^\s*(?:assign\s+)?[\w.\[\]:+\-' ]+?\s*(<=|=)(?!=)\s*", code)
    if match:
        return match.end(), False
    return 0, False


def closing(text, start):
    depth = 0
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return index
    return None


def invert(code):
    start, is_if = region(code)
    if not is_if:
        return None
    end = closing(code, start)
    if end is None:
        return None
    return code[:start] + "(!" + code[start:end + 1] + ")" + code[end + 1:]


def swap(code, pairs):
    start, is_if = region(code)
    if start == 0 and not is_if:
        return None
    tail = code[start:]
    found = [(match.start(), match.end(), new) for pattern, new in pairs
             for match in [re.search(pattern, tail)] if match]
    if not found:
        return None
    begin, end, new = min(found)
    return code[:start] + tail[:begin] + new + tail[end:]


def eq_ne(code):
    return swap(code, [("==", "!="), ("!=", "==")]) if not re.search("===|!==", code) else None


def lt_le(code):
    return swap(code, [("<=", "<"), ("<(?![<=])", "<=")]) if "<<" not in code else None


def and_or(code):
    result = swap(code, [("&&", "||"), (r"\|\|", "&&")])
    if result is None:
        result = swap(code, [("(?<![&|])&(?![&|])", "|"), (r"(?<![&|])\|(?![&|])", "&")])
    return result


def constant(code):
    return swap(code, [("1'b1", "1'b0"), ("1'b0", "1'b1")])


def off_by_one(code):
    start, is_if = region(code)
    if start == 0 and not is_if:
        return None
    tail = code[start:]
    for pattern in (r"\[(\d+)\]", r"[+-]\s*(\d+)\b(?!')", r"'\((\d+)\)"):
        match = re.search(pattern, tail)
        if match:
            value = str(int(match.group(1)) + 1)
            return code[:start] + tail[:match.start(1)] + value + tail[match.end(1):]
    return None


def drop_term(code):
    start, is_if = region(code)
    if start == 0 and not is_if:
        return None
    tail = code[start:]
    match = re.search(r"(?<=[\w\])'])\s*(\|\||&&|(?<![&|])[&|](?![&|=]))\s*", tail)
    if not match:
        return None
    operand = match.end()
    if tail[operand:operand + 1] == "(":
        end = closing(tail, operand)
        if end is None:
            return None
        end += 1
    else:
        word = re.match(r"[!~]?[\w.\[\]':]+", tail[operand:])
        if not word:
            return None
        end = operand + word.end()
    return code[:start] + tail[:match.start()] + tail[end:]


# Fixed operator order; a row takes one of the operators that fit its line.
OPERATORS = [invert, eq_ne, lt_le, and_or, constant, off_by_one, drop_term]


# LINES CHANGED SINCE A REVISION
# git blame marks a line that is older than the revision as a boundary line.
def changed_lines(root, path, since):
    result = subprocess.run(["git", "blame", "-s", f"{since}..", "--", str(path.relative_to(root))],
                            cwd=root, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"draw: git blame of {path} failed: {result.stderr.strip()}")
    lines = result.stdout.splitlines()
    if len(lines) != len(path.read_text().splitlines()):
        sys.exit(f"draw: git blame of {path} does not match the file; commit it first")
    return {number for number, line in enumerate(lines, 1) if not line.startswith("^")}


def candidates(root, since=None):
    found = {"control": [], "data": []}
    for path in sorted((root / "rtl").glob("*.sv")):
        if path.name.endswith("_pkg.sv"):
            continue
        recent = changed_lines(root, path, since) if since else None
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//", 1)[0].rstrip()
            if not code.strip() or "\t" in text or SKIP.search(code):
                continue
            if recent is not None and number not in recent:
                continue
            faults = [operator(code) for operator in OPERATORS]
            if any(faults):
                kind = "control" if CONTROL.search(code) else "data"
                found[kind].append(f"{path.relative_to(root)}:{number}")
    return found


def read_notes(path):
    lines = Path(path).read_text().splitlines()
    return [line for line in lines if line.startswith("#")]


def read_table(path):
    lines = [line for line in Path(path).read_text().splitlines() if not line.startswith("#")]
    if not lines or lines[0].split("\t") != COLUMNS:
        sys.exit(f"draw: {path} does not start with the header {' '.join(COLUMNS)}")
    rows = []
    for number, line in enumerate(lines[1:], 2):
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"draw: {path}:{number}: expected {len(COLUMNS)} fields")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def random_source(folder, label):
    stream = bytearray()
    counter = 0
    while len(stream) < 1 << 20:
        stream += hashlib.sha256(f"{SEED} {label} {counter}".encode()).digest()
        counter += 1
    path = Path(folder) / f"random_{label}"
    path.write_bytes(bytes(stream))
    return path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--per-class", type=int, default=15)
    parser.add_argument("--control", type=int, help="control rows to draw, in place of --per-class")
    parser.add_argument("--data", type=int, help="data rows to draw, in place of --per-class")
    parser.add_argument("--add", action="store_true", help="add rows to an existing table")
    parser.add_argument("--since", help="draw only from lines changed after this revision")
    args = parser.parse_args()

    root = Path.cwd()
    table = Path(args.table)
    rows = []
    notes = [NOTE]
    if table.exists():
        rows = read_table(table)
        notes = read_notes(table) or notes
        if rows and not args.add:
            sys.exit(f"draw: {table} already has rows, later draws only add (--add)")
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    draw_number = len(rows)

    found = candidates(root, args.since)
    picked = []
    with tempfile.TemporaryDirectory() as folder:
        for kind in ("control", "data"):
            count = getattr(args, kind)
            count = args.per_class if count is None else count
            if count == 0:
                continue
            pool = [item for item in found[kind] if item not in taken]
            source = random_source(folder, f"{draw_number} {kind}")
            result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                                    input="\n".join(pool) + "\n", capture_output=True, text=True,
                                    check=True)
            chosen = result.stdout.split()
            if len(chosen) < count:
                sys.exit(f"draw: only {len(chosen)} {kind} lines to draw from")
            picked += [(item, kind) for item in chosen]

    # ids keep growing after rows have left the table
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for item, kind in picked:
        file_name, number = item.rsplit(":", 1)
        text = (root / file_name).read_text().splitlines()[int(number) - 1]
        code, _, comment = text.partition("//")
        code = code.rstrip()
        faults = [fault for fault in (operator(code) for operator in OPERATORS) if fault]
        new = faults[(next_id - 1) % len(faults)] + text[len(code):]
        rows.append(dict(id=f"m{next_id:03d}", file=file_name, line=number, old=text, new=new,
                         unit=Path(file_name).stem, test=""))
        rows[-1]["class"] = kind
        next_id += 1

    lines = notes + ["\t".join(COLUMNS)] + ["\t".join(row[column] for column in COLUMNS) for row in rows]
    table.write_text("\n".join(lines) + "\n")
    print(f"draw: {len(picked)} rows added to {table}, {len(rows)} in all")


if __name__ == "__main__":
    main()
