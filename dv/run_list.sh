#!/usr/bin/env bash
# Build and run the testbench runs of one list
#
# usage: dv/run_list.sh <name> <top module> <file list> <runs list> <build dir>
# A runs list line is: run name; Verilator -G parameters; plus-args; expectation
# The expectation is "pass" or "known-failure: <reason>". Blank lines and lines
# starting with # are skipped. JOBS bounds the build jobs and runs in flight
# together, and the runs of a build start as soon as that build is done.
# The run's own seed (+CZ_SEED or +seed, else 1) also seeds the simulator,
# which draws the initial value of every flop and RAM word from it, unless
# the plus-args give a +verilator+seed of their own.
# ONLY, when set, keeps the lines whose plus-args contain it. COVERAGE=1
# builds with line, branch and cover point coverage and writes one coverage
# file per run under <build dir>/coverage, except for the parameter sets
# listed in COVERAGE_PLAIN_BUILDS (separated by commas), which are built and
# run without it.
set -uo pipefail

name=$1
top=$2
files=$3
runs=$4
build=$5
jobs=${JOBS:-$(nproc)}
coverage=${COVERAGE:-0}
log_dir=$build/logs
coverage_dir=$build/coverage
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

# Refuse a list whose runs share a seed, because two such runs draw the same
# stimulus and initial state
repeated=$(grep -v '^ *#' "$runs" | grep -oE '\+(CZ_SEED|seed)=[0-9]+' | sort | uniq -d | tr '\n' ' ')
[ -z "$repeated" ] || { echo "$name: FAIL, seeds used by more than one run in $runs: $repeated"; exit 1; }

# Keep coverage builds apart from plain ones. The run-once code (constructors,
# coverage point tables) is compiled without optimization, because at -O1 its
# largest unit took over twenty minutes at the default build with coverage.
# The testbench raises ZERODLY and SYMRSVDWORD warnings, which must not stop
# the build, while a $fatal or $error of an elaboration check must.
build_flags=(--binary --timing --assert -Wno-fatal -Werror-USERFATAL -Werror-USERERROR
  -Wno-lint -Wno-style -O2 --x-assign unique --x-initial unique -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0")
coverage_flags=(--coverage-line --coverage-user dv/coverage.vlt)
[ "$coverage" = 1 ] && mkdir -p "$coverage_dir"

instrumented() {
  local plain
  [ "$coverage" = 1 ] || return 1
  IFS=',' read -ra plain <<< "${COVERAGE_PLAIN_BUILDS:-}"
  for entry in "${plain[@]}"; do
    [ "$(echo "$entry" | xargs)" = "$1" ] && return 1
  done
  return 0
}

initial_seed() {
  local seed
  seed=$(echo "$1" | grep -oE '\+(CZ_SEED|seed)=[0-9]+' | head -1 | cut -d= -f2)
  echo "${seed:-1}"
}

key_of() {
  local key
  key=$(echo "$1" | tr -c 'A-Za-z0-9' '_')
  if instrumented "$1"; then echo "obj_${key:-plain}_coverage"; else echo "obj_${key:-plain}"; fi
}

# Print a step's wall time and CPU seconds from its time file
report_time() {
  local wall user system
  read -r wall user system < "$2"
  echo "$name: $1 in $wall s, CPU $(echo "$user $system" | awk '{ printf "%.1f", $1 + $2 }') s"
}

# Add up the CPU seconds of a set of time files
cpu_total() {
  cat "$@" 2>/dev/null | awk '{ total += $2 + $3 } END { printf "%.0f", total }'
}

# Collect the parameter sets, each built once
declare -A build_params
build_keys=()
for index in "${!run_names[@]}"; do
  key=$(key_of "${run_params[$index]}")
  if [ -z "${build_params[$key]+set}" ]; then
    build_params[$key]=${run_params[$index]}
    build_keys+=("$key")
  fi
  rm -f "$log_dir/${run_names[$index]}.status" "$log_dir/${run_names[$index]}.time" \
    "$coverage_dir/${run_names[$index]}.dat"
done
builds=${#build_keys[@]}
build_jobs=$(( jobs / builds > 0 ? jobs / builds : 1 ))
[ "$build_jobs" -le 2 ] || build_jobs=2

# Start every build, each with its share of the jobs and at most two. Each
# build waits for a machine-wide build slot (dv/build_slot.sh), so the
# builds of every list that runs at the same time share the memory.
for key in "${build_keys[@]}"; do
  params=${build_params[$key]}
  rm -f "$log_dir/build_$key.status" "$log_dir/build_$key.time"
  flags=("${build_flags[@]}")
  if instrumented "$params"; then
    flags+=("${coverage_flags[@]}")
    echo "$name: building $top ${params:-with default parameters}, with coverage"
  else
    echo "$name: building $top ${params:-with default parameters}"
  fi
  ( TIMEFORMAT="%R %U %S"
    { time { dv/build_slot.sh verilator "${flags[@]}" -j "$build_jobs" \
      --top-module "$top" dv/sim.vlt -f "$files" $params --Mdir "$build/$key" \
      > "$log_dir/build_$key.log" 2>&1; echo $? > "$log_dir/build_$key.code"; } ; } 2> "$log_dir/build_$key.time"
    report_time "built ${params:-default parameters}" "$log_dir/build_$key.time"
    mv "$log_dir/build_$key.code" "$log_dir/build_$key.status" ) &
done

# Start each run once its build is done, in list order, while fewer than
# JOBS runs and build jobs are in flight
started=()
running_runs() {
  local count=0 index
  for index in "${!started[@]}"; do
    [ -f "$log_dir/${run_names[$index]}.status" ] || count=$((count + 1))
  done
  echo $count
}
building_jobs() {
  local count=0 key
  for key in "${build_keys[@]}"; do
    [ -f "$log_dir/build_$key.status" ] || count=$((count + build_jobs))
  done
  echo $count
}
build_failed=0
pending=${#run_names[@]}
while [ $pending -gt 0 ]; do
  progress=0
  for index in "${!run_names[@]}"; do
    [ -n "${started[$index]+set}" ] && continue
    key=$(key_of "${run_params[$index]}")
    [ -f "$log_dir/build_$key.status" ] || continue
    run=${run_names[$index]}
    if [ "$(cat "$log_dir/build_$key.status")" != 0 ]; then
      started[$index]=1
      pending=$((pending - 1))
      echo 1 > "$log_dir/$run.status"
      echo "build failed" > "$log_dir/$run.log"
      build_failed=1
      continue
    fi
    [ $(( $(running_runs) + $(building_jobs) )) -lt "$jobs" ] || break
    coverage_args=()
    instrumented "${run_params[$index]}" && coverage_args=(+verilator+coverage+file+"$coverage_dir/$run.dat")
    seed_args=(+verilator+seed+"$(initial_seed "${run_plusargs[$index]}")")
    [[ "${run_plusargs[$index]}" == *+verilator+seed+* ]] && seed_args=()
    echo "$name: starting $run${seed_args[0]:+, initial state ${seed_args[0]}}"
    ( TIMEFORMAT="%R %U %S"
      { time { "$build/$key/V$top" "${seed_args[@]}" ${run_plusargs[$index]} +verilator+rand+reset+2 \
        "${coverage_args[@]}" > "$log_dir/$run.log" 2>&1; echo $? > "$log_dir/$run.code"; } ; } 2> "$log_dir/$run.time"
      report_time "ran $run" "$log_dir/$run.time"
      mv "$log_dir/$run.code" "$log_dir/$run.status" ) &
    started[$index]=1
    pending=$((pending - 1))
    progress=1
  done
  [ $progress = 1 ] || sleep 0.5
done
wait

for key in "${build_keys[@]}"; do
  if [ "$(cat "$log_dir/build_$key.status")" != 0 ]; then
    echo "$name: FAIL, build ${build_params[$key]:-with default parameters} failed, see $log_dir/build_$key.log"
    grep -E "%Error" "$log_dir/build_$key.log" | head -20
  fi
done
[ $build_failed = 0 ] || exit 1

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
    if [ "$coverage" = 1 ] && ! instrumented "${run_params[$index]}"; then
      echo "$name: $run runs without coverage, its build is listed in COVERAGE_PLAIN_BUILDS"
    fi
    if [ $result = pass ] && instrumented "${run_params[$index]}" && [ ! -s "$coverage_dir/$run.dat" ]; then
      failed=$((failed + 1))
      echo "$name: $run FAILED, it passed but wrote no coverage file $coverage_dir/$run.dat"
    elif [ $result = pass ]; then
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

build_times=() run_times=()
for key in "${build_keys[@]}"; do build_times+=("$log_dir/build_$key.time"); done
for run in "${run_names[@]}"; do run_times+=("$log_dir/$run.time"); done
echo "$name: CPU seconds, $(cpu_total "${build_times[@]}") in builds (${#build_keys[@]}), $(cpu_total "${run_times[@]}") in runs (${#run_names[@]})"
echo "$name: $passed passed, $failed failed, $known listed known failures"
[ $failed -eq 0 ]
