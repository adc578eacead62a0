#!/usr/bin/env bash
# Build and run the testbench runs of one list
#
# usage: dv/run_list.sh <name> <top module> <file list> <runs list> <build dir>
# A runs list line is: run name; Verilator -G parameters; plus-args; expectation
# The expectation is "pass" or "known-failure: <reason>". Blank lines and lines
# starting with # are skipped. Builds and runs go in parallel, JOBS at a time.
# ONLY, when set, keeps the lines whose plus-args contain it.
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

run_names=()
run_params=()
run_plusargs=()
run_expect=()
while IFS=';' read -r run params plusargs expect; do
  run=$(echo "$run" | xargs)
  [ -z "$run" ] && continue
  case "$run" in \#*) continue ;; esac
  if [ -n "${ONLY:-}" ] && [[ "$plusargs" != *"$ONLY"* ]]; then continue; fi
  run_names+=("$run")
  run_params+=("$(echo "$params" | xargs)")
  run_plusargs+=("$(echo "$plusargs" | xargs)")
  run_expect+=("$(echo "$expect" | xargs)")
done < "$runs"
[ ${#run_names[@]} -gt 0 ] || { echo "$name: FAIL, no runs in $runs"; exit 1; }

key_of() {
  local key
  key=$(echo "$1" | tr -c 'A-Za-z0-9' '_')
  echo "obj_${key:-plain}"
}

# Build each parameter set once
declare -A build_params
for index in "${!run_names[@]}"; do
  build_params[$(key_of "${run_params[$index]}")]=${run_params[$index]}
done
builds=${#build_params[@]}
build_jobs=$(( jobs / builds > 0 ? jobs / builds : 1 ))
for key in "${!build_params[@]}"; do
  params=${build_params[$key]}
  echo "$name: building $top ${params:-with default parameters}"
  ( start=$SECONDS; verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      -O2 --x-assign unique --x-initial unique -CFLAGS -O1 -j "$build_jobs" \
      --top-module "$top" dv/sim.vlt -f "$files" $params --Mdir "$build/$key" \
      > "$log_dir/build_$key.log" 2>&1; echo $? > "$log_dir/build_$key.status"
    echo "$name: built ${params:-default parameters} in $((SECONDS - start)) s" ) &
done
wait
for key in "${!build_params[@]}"; do
  if [ "$(cat "$log_dir/build_$key.status")" != 0 ]; then
    echo "$name: FAIL, build ${build_params[$key]:-with default parameters} failed, see $log_dir/build_$key.log"
    grep -E "%Error" "$log_dir/build_$key.log" | head -20
    exit 1
  fi
done

# Run every line, JOBS at a time
for index in "${!run_names[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do sleep 0.2; done
  run=${run_names[$index]}
  obj=$build/$(key_of "${run_params[$index]}")
  echo "$name: starting $run"
  ( start=$SECONDS; "$obj/V$top" ${run_plusargs[$index]} +verilator+seed+1 +verilator+rand+reset+2 \
      > "$log_dir/$run.log" 2>&1; echo $? > "$log_dir/$run.status"
    echo "$name: ran $run in $((SECONDS - start)) s" ) &
done
wait

# Classify
failed=0
known=0
passed=0
for index in "${!run_names[@]}"; do
  run=${run_names[$index]}
  expect=${run_expect[$index]}
  log=$log_dir/$run.log
  if [ "$(cat "$log_dir/$run.status")" = 0 ] && grep -q "PASS" "$log" &&
     ! grep -qE "FAIL|%Error|Assertion failed" "$log"; then
    result=pass
  else
    result=fail
  fi
  grep -E " target | measured " "$log" | sed "s/^/$name: $run: /"
  if [ "$expect" = "pass" ]; then
    if [ $result = pass ]; then
      passed=$((passed + 1))
      echo "$name: $run passed"
    else
      failed=$((failed + 1))
      echo "$name: $run FAILED, last lines of $log:"
      tail -15 "$log"
    fi
  else
    known=$((known + 1))
    if [ $result = pass ]; then
      failed=$((failed + 1))
      echo "$name: $run is listed as a known failure but passed; update the list ($expect)"
    else
      echo "$name: $run failed as listed (${expect#known-failure:})"
    fi
  fi
done

echo "$name: $passed passed, $failed failed, $known listed known failures"
[ $failed -eq 0 ]
