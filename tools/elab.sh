#!/usr/bin/env bash
# Design read of make elab: gatesyn lint under the chip rules, which also fails on the warnings in refused.
# Usage: tools/elab.sh TOP FILE_LIST
set -uo pipefail

top=${1:?top module}
list=${2:?file list}
command -v gatesyn >/dev/null || { echo "elab: missing tool gatesyn" >&2; exit 1; }

# SV-276 is a read by index that can pass the end of an array. The simulator gives x there and
# the netlist any value, so the two can differ without any check noticing.
refused='SV-276'

log=$(mktemp)
trap 'rm -f "$log"' EXIT
status=0
gatesyn lint --top "$top" --rules chip --no-latches -f "$list" > "$log" 2>&1 || status=$?
cat "$log"

if (( status != 0 )); then
  echo "elab: gatesyn lint failed (exit $status)"
  exit 1
fi
grep -q '^generated-by: gatesyn' "$log" || { echo "elab: the log has no gatesyn header"; exit 1; }
count=$(grep -cE "^Warning: \[($refused)\]" "$log")
if (( count > 0 )); then
  echo "elab: $count warning(s) of $refused, each refused"
  exit 1
fi
