#!/usr/bin/env bash
set -euo pipefail
set -f

if (( $# != 4 )); then
  echo "usage: equiv.sh OUTDIR TOP FILELIST NETLIST, with EQUIV_LIBS and EQUIV_BLACKBOXES set" >&2
  exit 2
fi

out_dir=$1
top=$2
file_list=$3
netlist=$4

: "${EQUIV_LIBS:?EQUIV_LIBS is not set}"
: "${EQUIV_WALL_S:=3600}"
for lib in $EQUIV_LIBS; do
  [[ -f $lib ]] || { echo "equiv: missing library $lib" >&2; exit 1; }
done
[[ -s $netlist ]] || { echo "equiv: missing netlist $netlist" >&2; exit 1; }

# eqcheck refuses inputs in its working folder and paths through links, so
# it runs in the real output folder with every input one folder below.
mkdir -p "$out_dir"
out_dir=$(cd "$out_dir" && pwd -P)
rm -rf "$out_dir/in" "$out_dir"/result.txt "$out_dir"/*.log
mkdir -p "$out_dir/in"
cp "$netlist" "$out_dir/in/net.v"

# REFERENCE
ref_args=(--top "$top" -o "$out_dir/in/ref.v" --findings "$out_dir/in/ref.found")
for lib in $EQUIV_LIBS; do
  ref_args+=(--lib "$lib")
done
for box in ${EQUIV_BLACKBOXES:-}; do
  ref_args+=(--blackbox "$box")
done
gatesyn ref "${ref_args[@]}" -f "$file_list" > "$out_dir/ref.log" 2>&1 || {
  cat "$out_dir/ref.log"
  echo "equiv: the reference was not written" >&2
  exit 1
}

# Under golden_x free an x of the reference has to be matched whatever value
# it takes, so findings of x and undriven nets make the check stricter, not
# weaker, and are only listed.
grep -E '^(x|z|undriven|latch|full_case|parallel_case) ' "$out_dir/in/ref.found" > "$out_dir/findings.txt" || true
if grep -E -q '^stop ' "$out_dir/in/ref.found"; then
  grep -E '^stop ' "$out_dir/in/ref.found" >&2
  echo "equiv: no reference was written" >&2
  exit 1
fi

# JOB
quoted_libs=$(for lib in $EQUIV_LIBS; do printf "'%s', " "$lib"; done)
cat > "$out_dir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${quoted_libs%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
reset: {rst_n: 0}
reset_cycles: 2
budget_wall_s: $EQUIV_WALL_S
JOB

# Only exit 0 is a pass; 2 is no answer and counts as a failure.
status=0
(cd "$out_dir" && eqcheck --config job.yaml) > "$out_dir/equiv.log" 2>&1 || status=$?
verdict=$(grep -o 'Verdict: .*' "$out_dir/equiv.log" | tail -n 1 || true)
echo "equivalence $top exit $status ${verdict:-no verdict}" | tee "$out_dir/result.txt"
exit "$status"
