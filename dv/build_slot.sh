#!/usr/bin/env bash
# Run a testbench build while holding a machine-wide build slot
#
# usage: dv/build_slot.sh <command> [arguments]
# The regression, the unit lists and the mutants start their Verilator builds
# together, and a build of the top-level testbench takes about 2 GiB in
# Verilator and about 1 GiB per compiler job. Without a bound, the builds of
# one CI run outgrow the memory of the build machine, which then spends its
# time reclaiming pages instead of compiling. Every build therefore waits for
# one of CZ_BUILD_SLOTS slots, by default one per 4 GiB of memory and at most
# one per core, shared through lock files by every process of the user on the
# machine. A slot is given back when the command ends, also when it is killed.
set -uo pipefail

[ $# -gt 0 ] || { echo "build_slot: FAIL, no command given"; exit 1; }
command -v flock > /dev/null 2>&1 || { echo "build_slot: FAIL, flock is not installed"; exit 1; }

memory_gib=$(awk '/^MemTotal:/ { printf "%d", $2 / 1048576 }' /proc/meminfo)
default_slots=$(( memory_gib / 4 ))
[ "$default_slots" -le "$(nproc)" ] || default_slots=$(nproc)
[ "$default_slots" -ge 1 ] || default_slots=1
slots=${CZ_BUILD_SLOTS:-$default_slots}
lock_dir=${CZ_BUILD_LOCKS:-${TMPDIR:-/tmp}/cz_build_slots_$(id -u)}
mkdir -p "$lock_dir" || { echo "build_slot: FAIL, cannot create $lock_dir"; exit 1; }

# Take the first free slot, then run the command under its lock
while :; do
  for slot in $(seq 1 "$slots"); do
    exec {lock}> "$lock_dir/slot$slot"
    if flock -n "$lock"; then
      "$@"
      status=$?
      exec {lock}>&-
      exit $status
    fi
    exec {lock}>&-
  done
  sleep 2
done
