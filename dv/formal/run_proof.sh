#!/usr/bin/env bash
# Run one SymbiYosys proof and report each task
#
# usage: dv/formal/run_proof.sh <sby file> <work prefix>
# Every task must end in PASS. A FAIL, an ERROR, an UNKNOWN or a time-out
# fails the run.
set -uo pipefail

sby_file=$1
prefix=$2
name=$(basename "$sby_file" .sby)
export TMPDIR=/tmp

[ -f "$sby_file" ] || { echo "formal: $name: FAIL, $sby_file missing"; exit 1; }
command -v sby >/dev/null 2>&1 || { echo "formal: $name: FAIL, sby is not installed"; exit 1; }
mkdir -p "$(dirname "$prefix")"

echo "formal: $name: starting"
TIMEFORMAT="%R %U %S"
{ time { ( cd "$(dirname "$sby_file")" && sby -f --prefix "$prefix" "$(basename "$sby_file")" ) > "$prefix.log" 2>&1; } ; } \
  2> "$prefix.time"
status=$?

# Collect each task's final line
results=$(grep -E "DONE \(" "$prefix.log" | sed -E 's/.*\[([^]]*)\] DONE \(([A-Z]+).*/\1 \2/')
if [ -z "$results" ]; then
  echo "formal: $name: FAIL, no task finished, see $prefix.log"
  exit 1
fi
failed=0
while read -r work result; do
  task=$(basename "$work")
  echo "formal: $task: $result"
  [ "$result" = PASS ] || failed=1
done <<< "$results"
echo "formal: $name: $(awk '{ printf "%.0f s, CPU %.0f s", $1, $2 + $3 }' "$prefix.time")"
if [ $status -ne 0 ] || [ $failed -ne 0 ]; then
  echo "formal: $name: FAIL, see $prefix.log"
  exit 1
fi
