#!/usr/bin/env bash
# Assertion probe runner
#
# usage: dv/checkers/run_probes.sh <probe table> <work folder>
# Each probe's fault is applied to its own copy of rtl/ by the mutant runner,
# which also runs every named test once on the unchanged RTL first. A probe
# fires when its test stops on one of the probe's assertions. ONLY, when set,
# keeps the probes whose name matches one of its words, each a name or a shell
# pattern such as counter_*.
set -uo pipefail

table=$1
work=$2

[ -f "$table" ] || { echo "probes: FAIL, table $table missing"; exit 1; }
mkdir -p "$work"

# Turn the probes into mutant rows, each at the one line that holds its old text
rows=$work/probes_as_mutants.tsv
: > "$rows"
names=() expects=()
while IFS=$'\t' read -r name file old new test expect; do
  [ -z "$name" ] && continue
  case "$name" in \#*) continue ;; esac
  if [ -n "${ONLY:-}" ]; then
    keep=0
    read -ra words <<< "$ONLY"
    for word in "${words[@]}"; do [[ "$name" == $word ]] && keep=1; done
    [ $keep = 1 ] || continue
  fi
  found=$(OLD=$old awk '{ text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text);
            if (text == ENVIRON["OLD"]) print NR }' "$file")
  if [ -z "$found" ] || [ "$(echo "$found" | wc -l)" != 1 ]; then
    echo "probes: FAIL, $name: the old line is not found exactly once in $file"
    exit 1
  fi
  printf '%s\t%s\t%s\t%s\tprobe\tprobe\t%s\t%s\t%s\t-\n' "$name" "$(basename "$file" .sv)" "$file" "$found" \
    "$old" "$new" "$test" >> "$rows"
  names+=("$name") expects+=("$expect")
done < "$table"
[ ${#names[@]} -gt 0 ] || { echo "probes: FAIL, no probes in $table"; exit 1; }
echo "probes: ${#names[@]} probes from $table"

# Run the faults. The mutant runner's own summary counts a probe that fires as killed.
ONLY="" dv/mutants/run.sh "$rows" "$work"

# Match the first assertion failure of each run against the probe's list
fired=0 missed=0 not_run=0
for index in "${!names[@]}"; do
  name=${names[$index]}
  result=$(cat "$work/$name/result" 2>/dev/null || echo missing)
  first=$(grep -m1 "Assertion failed in" "$work/$name/run.log" 2>/dev/null)
  hit=""
  for expect in ${expects[$index]}; do
    checker=${expect%%:*} label=${expect#*:}
    pattern="$checker\.sv:[0-9]+: Assertion failed in [^ ]*\.$label"
    # A label can also name the instance of a shared checker inside the checker
    [ "$label" = assert_ ] || pattern="$pattern(\.assert_[a-z_]+)?:"
    if echo "$first" | grep -qE "$pattern"; then hit=$expect; fi
  done
  case $result in
    failed)
      if [ -n "$hit" ]; then
        fired=$((fired + 1))
        echo "probes: $name fired $hit: ${first:0:200}"
      else
        missed=$((missed + 1))
        reason=${first:-$(grep -m1 -E "FAIL|%Fatal|watchdog" "$work/$name/run.log" | cut -c1-200)}
        echo "probes: $name DID NOT FIRE ${expects[$index]}, the test stopped on: $reason"
      fi ;;
    passed)
      missed=$((missed + 1))
      echo "probes: $name DID NOT FIRE ${expects[$index]}, the test passed" ;;
    *)
      not_run=$((not_run + 1))
      echo "probes: $name NOT RUN, $result, see $work/$name" ;;
  esac
done

echo "probes: $fired fired, $missed did not fire, $not_run not run, of ${#names[@]}"
[ $missed -eq 0 ] && [ $not_run -eq 0 ]
