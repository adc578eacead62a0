#!/usr/bin/env bash
# Mutant runner
#
# usage: dv/mutants/run.sh <table> <work folder>
# Each row's fault is applied to its own copy of rtl/ under the work folder,
# never to the repository, and the row's test is built against the copy and
# run. Every test named in the table first runs once on the unchanged RTL and
# must pass. JOBS rows run at a time. ONLY, when set, keeps the rows whose id
# or unit contains one of its words. KEEP=1 keeps the object folders.
# ERROR_LIMIT, when set, stops a top-level test at that many errors. An
# eleventh field, when present and not "-", is added to the row's run as
# plus-args.
set -uo pipefail

table=$1
work=$2
jobs=${JOBS:-4}
root=$(pwd)

[ -f "$table" ] || { echo "mutants: FAIL, table $table missing"; exit 1; }
mkdir -p "$work"
work=$(cd "$work" && pwd)

# Look up a test as list/run, and print its bench, file list, parameters and
# plus-args on separate lines
describe() {
  local list=${1%%/*} run=${1#*/} runs bench files line
  case $list in
    top) runs=dv/tests/cases/top.list bench=cz_tb_top files=dv/tb/files.f ;;
    *) runs=dv/unit/$list/runs.list bench=tb_$list files=dv/unit/$list/files.f ;;
  esac
  [ -f "$runs" ] || return 1
  line=$(grep -E "^$run *;" "$runs" | head -1)
  [ -n "$line" ] || return 1
  echo "$bench"
  echo "$files"
  echo "$line" | cut -d';' -f2 | xargs
  echo "$line" | cut -d';' -f3 | xargs
}

# Name the build of a test by its bench and parameters
build_key() {
  local fields
  mapfile -t fields < <(describe "$1")
  echo "${fields[0]}_${fields[2]}" | tr -c 'A-Za-z0-9_\n' '_'
}

# Copy the baseline objects whose sources and headers are unchanged into a
# new object folder. A .d file lists every header that its object was built
# from, and the precompiled header's own list stands behind every object
# that includes it, so an object is reused only when every input of its
# compile is identical.
reuse_objects() {
  local base=$1 new=$2 file name target deps pch_changed=0 stamp reused=()
  local -A changed
  echo 0 > "$new/../reuse"
  for file in "$base"/*.mk; do
    cmp -s "$file" "$new/${file##*/}" || return 0
  done
  for file in "$base"/*.cpp "$base"/*.h; do
    cmp -s "$file" "$new/${file##*/}" || changed[${file##*/}]=1
  done
  for file in "$base"/*__pch.h.*.d; do
    [ -f "$file" ] || continue
    for name in $(sed -e 's/\\$//' -e 's/^[^:]*://' "$file"); do
      [ -n "${changed[$name]:-}" ] && pch_changed=1
    done
  done
  for file in "$base"/*.d; do
    case $file in *__ver.d) continue ;; esac
    target=$(sed -n '1s/:.*//p' "$file")
    deps=$(sed -e 's/\\$//' -e 's/^[^:]*://' "$file")
    for name in $deps; do
      [ -n "${changed[$name]:-}" ] && continue 2
      [[ $name == *__pch.h && $pch_changed == 1 ]] && continue 2
    done
    cp "$base/$target" "$file" "$new/" && reused+=("$new/$target" "$new/${file##*/}")
  done
  # Date every reused file after the new sources, all alike, so make takes
  # them as current
  stamp=$(date +%s.%N)
  [ ${#reused[@]} -gt 0 ] && touch -d "@$stamp" "${reused[@]}"
  echo "$(( ${#reused[@]} / 2 ))" > "$new/../reuse"
  echo "${#changed[@]}" > "$new/../changed"
}

# Verilate and compile a test's bench in a folder that holds source/rtl and
# a link source/dv. With a baseline object folder, unchanged objects are
# reused. Returns non-zero on a build error.
build() {
  local TIMEFORMAT="%R %U %S" status
  { time { build_steps "$@"; } ; } 2> "$2/build.time"
  status=$?
  return $status
}

# Each Verilator and compiler step holds a machine-wide build slot
# (dv/build_slot.sh), so the mutants share the memory with the regression
build_steps() {
  local test=$1 out=$2 base=${3:-} fields
  mapfile -t fields < <(describe "$test")
  (cd "$out/source" && "$root/dv/build_slot.sh" verilator --cc --exe --main --timing --assert \
      -Wno-fatal -Werror-USERFATAL -Werror-USERERROR -Wno-lint -Wno-style \
      -O2 --x-assign unique --x-initial unique --output-groups 0 \
      --top-module "${fields[0]}" dv/sim.vlt -f "${fields[1]}" ${fields[2]} --Mdir ../obj) \
    > "$out/build.log" 2>&1 || return 1
  [ -z "$base" ] || reuse_objects "$base" "$out/obj"

  # A changed header rebuilds nearly every object, which compiles faster as
  # a few large files than as the single files kept for reuse
  if [ -n "$base" ] && [ "$(cat "$out/reuse")" -lt $(( $(ls "$base"/*.o | wc -l) / 2 )) ]; then
    rm -rf "$out/obj"
    (cd "$out/source" && "$root/dv/build_slot.sh" verilator --cc --exe --main --timing --assert \
        -Wno-fatal -Werror-USERFATAL -Werror-USERERROR -Wno-lint -Wno-style \
        -O2 --x-assign unique --x-initial unique --output-groups 4 \
        --top-module "${fields[0]}" dv/sim.vlt -f "${fields[1]}" ${fields[2]} --Mdir ../obj) \
      >> "$out/build.log" 2>&1 || return 1
    echo "grouped rebuild" >> "$out/reuse"
  fi

  # Compile the run-once code (constructors, initial blocks) without
  # optimization, as the regression does, because its speed does not count
  "$root/dv/build_slot.sh" make -C "$out/obj" -f "V${fields[0]}.mk" -j "${4:-1}" OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 \
    >> "$out/build.log" 2>&1
}

# Run a test from a built object folder under a wall-clock limit, and write
# the result (passed, failed, timeout or crashed) and the seconds taken
run() {
  local test=$1 source=$2 obj=$3 out=$4 limit=$5 extra=${6:-} fields start status seed
  mapfile -t fields < <(describe "$test")
  start=$(date +%s)

  # Draw the initial state from the run's own seed, as dv/run_list.sh does
  seed=$(echo "${fields[3]}" | grep -oE '\+(CZ_SEED|seed)=[0-9]+' | head -1 | cut -d= -f2)
  TIMEFORMAT="%R %U %S"
  { time { (cd "$source" && timeout "$limit" "$obj/V${fields[0]}" +verilator+seed+"${seed:-1}" ${fields[3]} $extra \
     +verilator+rand+reset+2) \
    > "$out/run.log" 2>&1; } ; } 2> "$out/run.time"
  status=$?
  echo $(( $(date +%s) - start )) > "$out/seconds"
  if [ $status = 124 ]; then
    echo timeout > "$out/result"
  elif [ $status = 0 ] && grep -q "PASS" "$out/run.log" &&
       ! grep -qE "FAIL|%Error|%Fatal|Assertion failed" "$out/run.log"; then
    echo passed > "$out/result"
  elif grep -qE "FAIL|%Fatal|Assertion failed|watchdog" "$out/run.log"; then
    echo failed > "$out/result"
  else
    echo crashed > "$out/result"
  fi
}

# Prove a row equivalent with its eqy file, gold on rtl/ and gate on the copy
prove() {
  local id=$1 out=$2 config=dv/mutants/equivalence/$1.eqy
  if [ ! -f "$config" ]; then
    echo no-proof > "$out/result"
    return
  fi
  sed -e "s#@GOLD@#$root/rtl#g" -e "s#@GATE@#$out/source/rtl#g" "$config" > "$out/$id.eqy"
  if (cd "$out" && TMPDIR=/tmp timeout 1800 eqy -f -d eqy "$id.eqy") > "$out/eqy.log" 2>&1 &&
     grep -q "DONE (PASS" "$out/eqy.log"; then
    echo equivalent > "$out/result"
  else
    echo not-proved > "$out/result"
  fi
}

# Make a folder with a copy of rtl/ and a link to dv/
make_source() {
  rm -rf "$1"
  mkdir -p "$1/source"
  cp -r rtl "$1/source/rtl"
  ln -s "$root/dv" "$1/source/dv"
}

# Print the CPU seconds of a time file, or of a set of them added up
cpu_of() {
  cat "$@" 2>/dev/null | awk '{ total += $2 + $3 } END { printf "%.0f", total }'
}

wait_for_slot() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do sleep 1; done
}

# Read the table
ids=() units=() files=() lines=() kinds=() olds=() news=() tests=() waivers=() extras=()
while IFS=$'\t' read -r id unit file line kind operator old new test waiver extra; do
  [ -z "$id" ] && continue
  case "$id" in \#*) continue ;; esac
  if [ -n "${ONLY:-}" ]; then
    keep=0
    for word in $ONLY; do [[ "$id $unit" == *"$word"* ]] && keep=1; done
    [ $keep = 1 ] || continue
  fi
  ids+=("$id") units+=("$unit") files+=("$file") lines+=("$line") kinds+=("$kind")
  olds+=("$old") news+=("$new") tests+=("$test") waivers+=("${waiver:--}")
  [ "${extra:--}" = - ] && extra=""
  extras+=("$extra")
done < "$table"
[ ${#ids[@]} -gt 0 ] || { echo "mutants: FAIL, no rows in $table"; exit 1; }
waived_rows=0
for waiver in "${waivers[@]}"; do
  [ "$waiver" != - ] && [[ $waiver != equivalent:* ]] && waived_rows=$((waived_rows + 1))
done
echo "mutants: ${#ids[@]} rows from $table, $waived_rows with a waiver, $jobs at a time"

# Build every bench once on the unchanged RTL, and run every named test
mapfile -t baseline_tests < <(printf '%s\n' "${tests[@]}" | sort -u)
declare -A key_of build_test
for test in "${baseline_tests[@]}"; do
  if ! describe "$test" > /dev/null; then
    echo "mutants: FAIL, test $test is not in any runs list"
    exit 1
  fi
  key_of[$test]=$(build_key "$test")
  build_test[${key_of[$test]}]=$test
done
for key in "${!build_test[@]}"; do
  wait_for_slot
  echo "mutants: building ${build_test[$key]%%/*} bench on the unchanged RTL"
  ( make_source "$work/base/$key"
    build "${build_test[$key]}" "$work/base/$key" "" 2 || echo build-error > "$work/base/$key/result" ) &
done
wait
for key in "${!build_test[@]}"; do
  if [ -f "$work/base/$key/result" ]; then
    echo "mutants: FAIL, ${build_test[$key]%%/*} bench does not build on the unchanged RTL, see $work/base/$key/build.log"
    exit 1
  fi
  echo "mutants: built ${build_test[$key]%%/*} bench on the unchanged RTL, CPU $(cpu_of "$work/base/$key/build.time") s"
done
for test in "${baseline_tests[@]}"; do
  wait_for_slot
  echo "mutants: baseline $test"
  out=$work/base/${test//\//.}
  mkdir -p "$out"
  run "$test" "$work/base/${key_of[$test]}/source" "$work/base/${key_of[$test]}/obj" "$out" 3600 &
done
wait
declare -A limit watchdog
for test in "${baseline_tests[@]}"; do
  out=$work/base/${test//\//.}
  if [ "$(cat "$out/result")" != passed ]; then
    echo "mutants: FAIL, baseline $test $(cat "$out/result") on the unchanged RTL, see $out/run.log"
    exit 1
  fi
  # Allow a mutant ten times the baseline run, and at least ten minutes. The
  # cycle watchdog below ends a hung run long before that, and a loaded CI
  # machine must not turn a watchdog kill into a wall-clock time-out.
  seconds=$(cat "$out/seconds")
  limit[$test]=$(( 10 * seconds > 600 ? 10 * seconds : 600 ))

  # A top-level test keeps checking lookups while its commands hang, so its
  # cycle watchdog is set to three times the cycles of the baseline run
  watchdog[$test]=""
  if [ "${test%%/*}" = top ]; then
    cycles=$(grep -o '^\[[0-9]*\]' "$out/run.log" | tail -1 | tr -d '[]')
    watchdog[$test]="+CZ_WATCHDOG=$(( 3 * ${cycles:-0} + 10000 ))${ERROR_LIMIT:+ +CZ_ERROR_LIMIT=$ERROR_LIMIT}"
  fi
  echo "mutants: baseline $test passed in $seconds s, CPU $(cpu_of "$out/run.time") s, mutant limit ${limit[$test]} s ${watchdog[$test]}"
done

# Apply each fault to a copy and run its test
for index in "${!ids[@]}"; do
  id=${ids[$index]} file=${files[$index]} line=${lines[$index]} test=${tests[$index]}
  out=$work/$id
  make_source "$out"

  # Find the old text on its line, or once elsewhere in the file
  found=$(OLD=${olds[$index]} awk '{ text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text);
            if (text == ENVIRON["OLD"]) print NR }' "$file")
  if [[ $'\n'$found$'\n' == *$'\n'$line$'\n'* ]]; then
    at=$line
  elif [ -n "$found" ] && [ "$(echo "$found" | wc -l)" = 1 ]; then
    at=$found
    echo "mutants: $id note, the old text moved from line $line to line $at of $file"
  else
    echo "line-gone" > "$out/result"
    continue
  fi
  NEW=${news[$index]} AT=$at awk '
    NR == ENVIRON["AT"] { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] }
    { print }' "$file" > "$out/source/$file"
  if cmp -s "$file" "$out/source/$file"; then
    echo "unchanged" > "$out/result"
    continue
  fi
  diff "$file" "$out/source/$file" > "$out/change.diff"

  # A fault shown equivalent is proved again on the copy instead of simulated
  if [[ ${waivers[$index]} == equivalent:* ]]; then
    wait_for_slot
    echo "mutants: $id starting, ${units[$index]} line $at, equivalence proof"
    ( prove "$id" "$out"
      echo "mutants: $id done, $(cat "$out/result")" ) &
    continue
  fi

  wait_for_slot
  echo "mutants: $id starting, ${units[$index]} line $at, $test"
  ( if build "$test" "$out" "$work/base/${key_of[$test]}/obj"; then
      run "$test" "$out/source" "$out/obj" "$out" "${limit[$test]}" "${watchdog[$test]} ${extras[$index]}"
    else
      echo build-error > "$out/result"
    fi
    [ "${KEEP:-0}" = 1 ] || rm -rf "$out/obj"
    echo "mutants: $id done, $(cat "$out/result"), $(head -1 "$out/reuse" 2>/dev/null || echo 0) objects reused," \
      "CPU $(cpu_of "$out/build.time") s to build and $(cpu_of "$out/run.time") s to run" ) &
done
wait

# Report one line per row
killed=0 equivalent=0 survived=0 waived=0 not_run=0
for index in "${!ids[@]}"; do
  id=${ids[$index]} out=$work/${ids[$index]}
  result=$(cat "$out/result" 2>/dev/null || echo missing)
  where="${units[$index]}:${lines[$index]} ${kinds[$index]}, ${tests[$index]}"
  case $result in
    failed)
      killed=$((killed + 1))
      reason=$(grep -m1 -E "FAIL|%Fatal|Assertion failed|watchdog" "$out/run.log" | cut -c1-150)
      echo "mutants: $id killed ($where) after $(cat "$out/seconds") s: $reason" ;;
    passed)
      if [ "${waivers[$index]}" != - ]; then
        waived=$((waived + 1))
        echo "mutants: $id survived, waived ($where): ${waivers[$index]}"
      else
        survived=$((survived + 1))
        echo "mutants: $id SURVIVED ($where)"
      fi ;;
    equivalent)
      equivalent=$((equivalent + 1))
      echo "mutants: $id equivalent ($where), proved by eqy: ${waivers[$index]#equivalent: }" ;;
    not-proved | no-proof)
      not_run=$((not_run + 1))
      echo "mutants: $id NOT RUN, the equivalence proof $([ "$result" = no-proof ] && echo "is missing" || echo "failed"), see $out" ;;
    line-gone)
      not_run=$((not_run + 1))
      echo "mutants: $id NOT RUN, the old text is gone from ${files[$index]}" ;;
    build-error)
      not_run=$((not_run + 1))
      echo "mutants: $id NOT RUN, the copy does not build, see $out/build.log" ;;
    *)
      not_run=$((not_run + 1))
      echo "mutants: $id NOT RUN, the test ended as $result, see $out" ;;
  esac
done

row_builds=() row_runs=()
for id in "${ids[@]}"; do row_builds+=("$work/$id/build.time") row_runs+=("$work/$id/run.time"); done
echo "mutants: CPU seconds, $(cpu_of "$work"/base/*/build.time) in baseline builds," \
  "$(cpu_of "$work"/base/*/run.time) in baseline runs, $(cpu_of "${row_builds[@]}") in mutant builds," \
  "$(cpu_of "${row_runs[@]}") in mutant runs"
echo "mutants: $killed killed, $equivalent equivalent, $survived survived, $waived waived, $not_run not run, of ${#ids[@]}"
if [ $waived_rows -gt 2 ]; then
  echo "mutants: FAIL, $waived_rows rows carry a waiver, at most 2 may"
fi
[ $survived -eq 0 ] && [ $not_run -eq 0 ] && [ $waived_rows -le 2 ]
