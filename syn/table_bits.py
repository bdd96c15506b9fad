#!/usr/bin/env python3
import argparse
import gzip
import re
import sys
from collections import Counter, defaultdict

INSTANCE = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\(")
CELL = re.compile(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)")
GROUP = re.compile(r"^\s*(ff|ff_bank|latch|latch_bank|memory)\s*\(")
ATTRIBUTE = re.compile(r"^\s*(address_width|word_width)\s*:\s*(\d+)")
BIT_INDEX = re.compile(r"(\[\d+\])+$")


def fail(message):
    sys.exit(f"table_bits: {message}")


def read_libraries(paths):
    """Give the register cells and the macro cells (name to bits) of Liberty files."""
    registers = set()
    macros = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        try:
            with opener(path, "rt", errors="replace") as library:
                cell = None
                widths = {}
                for line in library:
                    match = CELL.match(line)
                    if match:
                        cell = match.group(1)
                        widths = {}
                        continue
                    if cell is None:
                        continue
                    match = GROUP.match(line)
                    if match and match.group(1) == "memory":
                        macros[cell] = None
                    elif match:
                        registers.add(cell)
                    match = ATTRIBUTE.match(line)
                    if match and cell in macros:
                        widths[match.group(1)] = int(match.group(2))
                        if len(widths) == 2:
                            macros[cell] = (1 << widths["address_width"]) * widths["word_width"]
        except OSError as error:
            fail(f"cannot read library: {error}")
    unsized = sorted(cell for cell, bits in macros.items() if bits is None)
    if unsized:
        fail(f"memory cells without address and word width: {' '.join(unsized)}")
    if not registers:
        fail("no register cells in the libraries")
    return registers, macros


def read_groups(path):
    """Give (pattern, regex, reason) rows of the table register list."""
    groups = []
    try:
        text = open(path).read()
    except OSError as error:
        fail(f"cannot read group list: {error}")
    for number, raw in enumerate(text.splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split(None, 1)
        if len(fields) < 2:
            fail(f"{path}:{number}: expected a register pattern and a reason")
        pattern, reason = fields
        regex = re.compile("^" + ".*".join(re.escape(part) for part in pattern.split("*")) + "$")
        groups.append((pattern, regex, reason))
    if not groups:
        fail(f"no groups in {path}")
    return groups


parser = argparse.ArgumentParser()
parser.add_argument("netlist")
parser.add_argument("--top", required=True)
parser.add_argument("--lib", action="append", default=[], help="Liberty file of the synthesis")
parser.add_argument("--groups", required=True, help="register groups that hold table entries")
parser.add_argument("--flop-array", required=True, help="register name pattern of flop-built RAMs")
parser.add_argument("--exclude", action="append", default=[], help="instance path prefix left out")
parser.add_argument("--rules", type=int, required=True)
parser.add_argument("--limit", type=float, help="table bits per rule allowed; without it the figure is only reported")
parser.add_argument("-o", "--output", required=True)
args = parser.parse_args()

register_cells, macro_cells = read_libraries(args.lib)
groups = read_groups(args.groups)
flop_array = re.compile("^" + ".*".join(re.escape(part) for part in args.flop_array.split("*")) + "$")

try:
    lines = open(args.netlist).read().splitlines()
except OSError as error:
    fail(f"cannot read netlist: {error}")
if not any(re.match(rf"^\s*module\s+{re.escape(args.top)}\b", line) for line in lines):
    fail(f"netlist has no module {args.top}")
if not any(line.strip() == "endmodule" for line in lines):
    fail("netlist has no endmodule, it may be cut off")


def excluded(path):
    return any(path.startswith(prefix + "/") for prefix in args.exclude)


# NETLIST
# Registers are named by the signal they hold; the bit index and the suffix
# that synthesis appends after a dollar sign are dropped.
macros_counted = Counter()
macros_excluded = Counter()
group_bits = Counter()
group_names = defaultdict(set)
other_registers = Counter()
unclassified = Counter()
for line in lines:
    match = INSTANCE.match(line)
    if not match:
        continue
    cell, instance = match.groups()
    path = instance.lstrip("\\").split("$", 1)[0]
    if cell in macro_cells:
        bucket = macros_excluded if excluded(path) else macros_counted
        bucket[cell] += 1
        continue
    if cell not in register_cells:
        continue
    signal = BIT_INDEX.sub("", path)
    if excluded(signal):
        other_registers[re.sub(r"\[\d+\]", "[*]", signal)] += 1
        continue
    for pattern, regex, _ in groups:
        if regex.match(signal):
            group_bits[pattern] += 1
            group_names[pattern].add(re.sub(r"\[\d+\]", "[*]", signal))
            break
    else:
        name = re.sub(r"\[\d+\]", "[*]", signal)
        if flop_array.match(signal):
            unclassified[name] += 1
        other_registers[name] += 1

# CHECKS
# A listed group that matches nothing means the RTL was renamed under the
# list, and a flop-built RAM outside every group would drop out unseen.
problems = []
if not macros_counted:
    problems.append("no macro instances outside the excluded units")
for pattern, _, _ in groups:
    if not group_bits[pattern]:
        problems.append(f"group {pattern} matches no register")
for name, bits in sorted(unclassified.items()):
    problems.append(f"flop-built RAM {name} ({bits} bits) is in no group")
if problems:
    fail("\n  ".join(["the count is incomplete:"] + problems))

# REPORT
macro_bits = sum(count * macro_cells[cell] for cell, count in macros_counted.items())
flop_bits = sum(group_bits.values())
total_bits = macro_bits + flop_bits
per_rule = total_bits / args.rules
rows = ["MACROS", f"{'cell':24} {'count':>6} {'bits':>10}  counted"]
for bucket, flag in ((macros_counted, "yes"), (macros_excluded, "no")):
    for cell, count in sorted(bucket.items()):
        rows.append(f"{cell:24} {count:6} {count * macro_cells[cell]:10}  {flag}")
rows += ["", "FLOP TABLES", f"{'register group':48} {'bits':>8}  reason"]
for pattern, _, reason in groups:
    rows.append(f"{pattern:48} {group_bits[pattern]:8}  {reason}")
rows += ["", "LARGEST REGISTERS NOT COUNTED", f"{'register':72} {'bits':>8}"]
for name, bits in other_registers.most_common(12):
    rows.append(f"{name:72} {bits:8}")
rows += [
    "",
    "SUMMARY",
    f"excluded {' '.join(args.exclude) or '-'}",
    f"macro_bits {macro_bits}",
    f"flop_table_bits {flop_bits}",
    f"table_bits {total_bits}",
    f"rules {args.rules}",
    f"macro_bits_per_rule {macro_bits / args.rules:.1f}",
    f"flop_table_bits_per_rule {flop_bits / args.rules:.1f}",
    f"table_bits_per_rule {per_rule:.1f}",
    f"limit_per_rule {args.limit:g} {'met' if per_rule <= args.limit else 'MISSED'}"
    if args.limit is not None
    else "limit_per_rule none",
]

with open(args.output, "w") as report:
    report.write("\n".join(rows) + "\n")
print("\n".join(rows))
if args.limit is not None and per_rule > args.limit:
    fail(f"{per_rule:.1f} table bits per rule is over the limit of {args.limit:g}")
