#!/usr/bin/env bash
set -euo pipefail
set -f

if (( $# != 4 )); then
  echo "usage: synth.sh OUTDIR TOP FILELIST SDC, with SYNTH_LIBS and SYNTH_DONT_USE set" >&2
  exit 2
fi

out_dir=$1
top=$2
file_list=$3
sdc=$4
script=$(dirname "$0")/synth.tcl

: "${SYNTH_LIBS:?SYNTH_LIBS is not set}"
for lib in $SYNTH_LIBS; do
  [[ -f $lib ]] || { echo "synth: missing library $lib" >&2; exit 1; }
done
mkdir -p "$out_dir"
rm -f "$out_dir"/*.v "$out_dir"/*.txt

export SYNTH_THREADS=${SYNTH_THREADS:-$(nproc)}
export SYNTH_DONT_USE=${SYNTH_DONT_USE:-}
export SYNTH_WORST=${SYNTH_WORST:-20}
export SYNTH_SLACK_LIMIT=${SYNTH_SLACK_LIMIT:-150}

status=0
gatesyn "$script" "$out_dir" "$top" "$file_list" "$sdc" > "$out_dir/synth.log" 2>&1 || status=$?
cat "$out_dir/synth.log"

# An SDC line that gatesyn cannot run, or a port left without a delay, is only
# a warning or a note there, so refuse both here.
if grep -E -q 'SDC-00(2|6)' "$out_dir/synth.log"; then
  echo "synth: constraints not fully applied, see SDC messages above" >&2
  exit 1
fi
if (( status != 0 )); then
  echo "synth: gatesyn exited with $status" >&2
  exit "$status"
fi
[[ -s $out_dir/$top.v ]] || { echo "synth: no netlist written" >&2; exit 1; }
[[ -s $out_dir/timing.txt ]] || { echo "synth: no timing summary written" >&2; exit 1; }
