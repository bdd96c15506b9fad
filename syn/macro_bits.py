#!/usr/bin/env python3
import argparse
import re
import sys
from collections import Counter

MACRO = re.compile(r"^\s*(fakeram\w*?_(\d+)x(\d+))\s+(\\\S+|\w+)\s*\(")


def fail(message):
    sys.exit(f"macro_bits: {message}")


parser = argparse.ArgumentParser()
parser.add_argument("netlist")
parser.add_argument("--top", required=True)
parser.add_argument("--exclude", action="append", default=[], help="instance path prefix left out")
parser.add_argument("--rules", type=int, required=True)
parser.add_argument("-o", "--output", required=True)
args = parser.parse_args()

try:
    lines = open(args.netlist).read().splitlines()
except OSError as error:
    fail(f"cannot read netlist: {error}")

if not any(re.match(rf"^\s*module\s+{re.escape(args.top)}\b", line) for line in lines):
    fail(f"netlist has no module {args.top}")
if not any(line.strip() == "endmodule" for line in lines):
    fail("netlist has no endmodule, it may be cut off")

counted = Counter()
excluded = Counter()
for line in lines:
    match = MACRO.match(line)
    if not match:
        continue
    cell, depth, width, instance = match.groups()
    path = instance.lstrip("\\")
    bucket = excluded if any(path.startswith(prefix + "/") for prefix in args.exclude) else counted
    bucket[(cell, int(depth), int(width))] += 1

# A netlist without macros means the tables were built from flops, which the
# count below would not see.
if not counted:
    fail("no macro instances outside the excluded units")

total_bits = sum(count * depth * width for (_, depth, width), count in counted.items())
rows = ["macro count depth width bits counted"]
for bucket, flag in ((counted, "yes"), (excluded, "no")):
    for (cell, depth, width), count in sorted(bucket.items()):
        rows.append(f"{cell} {count} {depth} {width} {count * depth * width} {flag}")

with open(args.output, "w") as report:
    report.write("\n".join(rows) + "\n\n")
    report.write(f"excluded {' '.join(args.exclude) or '-'}\n")
    report.write(f"total_bits {total_bits}\n")
    report.write(f"rules {args.rules}\n")
    report.write(f"bits_per_rule {total_bits / args.rules:.1f}\n")
print(open(args.output).read(), end="")
