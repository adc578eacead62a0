#!/usr/bin/env bash
# Build and run the testbench runs of one list
#
# usage: dv/run_list.sh <name> <top module> <file list> <runs list> <build dir>
# A runs list line is: run name; Verilator -G parameters; plus-args; expectation
# The expectation is "pass" or "known-failure: <reason>". Blank lines and lines
# starting with # are skipped.
set -uo pipefail

name=$1
top=$2
files=$3
runs=$4
build=$5
jobs=${JOBS:-$(nproc)}
log_dir=$build/logs
mkdir -p "$log_dir"

[ -f "$files" ] || { echo "$name: FAIL, file list $files missing"; exit 1; }
[ -f "$runs" ] || { echo "$name: FAIL, runs list $runs missing"; exit 1; }

failed=0
known=0
passed=0
declare -A built

while IFS=';' read -r run params plusargs expect; do
  run=$(echo "$run" | xargs)
  [ -z "$run" ] && continue
  case "$run" in \#*) continue ;; esac
  params=$(echo "$params" | xargs)
  plusargs=$(echo "$plusargs" | xargs)
  expect=$(echo "$expect" | xargs)

  # One build per parameter set
  key=$(echo "$params" | tr -c 'A-Za-z0-9' '_')
  obj=$build/obj_${key:-plain}
  if [ -z "${built[$key]:-}" ]; then
    echo "$name: building $top ${params:-(default parameters)}"
    if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
        -O2 --x-assign unique --x-initial unique -CFLAGS -O1 -j "$jobs" \
        --top-module "$top" -f "$files" $params --Mdir "$obj" \
        > "$log_dir/build_$key.log" 2>&1; then
      echo "$name: FAIL, build of ${params:-default parameters} failed, see $log_dir/build_$key.log"
      tail -20 "$log_dir/build_$key.log"
      exit 1
    fi
    built[$key]=1
  fi

  # Run and classify
  log=$log_dir/$run.log
  echo "$name: running $run"
  "$obj/V$top" $plusargs +verilator+seed+1 +verilator+rand+reset+2 > "$log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -q "PASS" "$log" && ! grep -qE "FAIL|%Error|Assertion failed" "$log"; then
    result=pass
  else
    result=fail
  fi
  if [ "$expect" = "pass" ]; then
    if [ $result = pass ]; then
      passed=$((passed + 1)); echo "$name: $run passed"
    else
      failed=$((failed + 1)); echo "$name: $run FAILED, last lines of $log:"; tail -15 "$log"
    fi
  else
    known=$((known + 1))
    if [ $result = pass ]; then
      echo "$name: $run is listed as a known failure but passed; update the list (${expect})"
      failed=$((failed + 1))
    else
      echo "$name: $run failed as listed (${expect#known-failure:})"
    fi
  fi
done < "$runs"

echo "$name: $passed passed, $failed failed, $known listed known failures"
[ $((passed + failed + known)) -gt 0 ] || { echo "$name: FAIL, no runs in $runs"; exit 1; }
[ $failed -eq 0 ]
