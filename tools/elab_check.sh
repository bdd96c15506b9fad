#!/usr/bin/env bash
set -euo pipefail

if (( $# < 2 )); then
  echo "usage: elab_check.sh 'CODES' COMMAND..., CODES the warnings that fail the check" >&2
  exit 2
fi

codes=$1
shift
log=$(mktemp)
trap 'rm -f "$log"' EXIT

status=0
"$@" > "$log" 2>&1 || status=$?
cat "$log"
(( status == 0 )) || exit "$status"

# WARNINGS THAT FAIL
found=0
for code in $codes; do
  if grep -F "[$code]" "$log" > /dev/null; then
    echo "elab: failed on $code:" >&2
    grep -F "[$code]" "$log" >&2
    found=1
  fi
done
exit "$found"
