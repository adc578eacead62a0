#!/bin/bash
# Release layouts under a memory budget

pnr_dir=$1
budget=$2
jobs=$3
shift 3
log_dir=$pnr_dir/logs
mkdir -p "$log_dir"

# Check the arguments
[[ $budget =~ ^[0-9]+$ && $jobs =~ ^[1-9][0-9]*$ ]] ||
  { echo "pnr-release: FAIL, budget '$budget' GB or jobs '$jobs' is not a whole number"; exit 1; }
[[ -n $PNR_UNIT_COMMAND && -n $PNR_CHECK_COMMAND ]] ||
  { echo "pnr-release: FAIL, PNR_UNIT_COMMAND or PNR_CHECK_COMMAND is empty"; exit 1; }
tops=()
for entry in "$@"; do
  [[ $entry =~ ^[a-z0-9_]+:[0-9]+$ ]] ||
    { echo "pnr-release: FAIL, no PNR_MEMORY figure for ${entry%%:*}"; exit 1; }
  tops+=("${entry%%:*}")
done

# Order the tops by memory, largest first
mapfile -t queue < <(printf '%s\n' "$@" | sort -s -t: -k2,2nr)
echo "pnr-release: ${#tops[@]} tops, at most $jobs at once within $budget GB"

declare -A running memory
used=0
failed=()

start() {
  local top=$1
  memory[$top]=$2
  rm -rf "$pnr_dir"/{logs,results,reports,objects}/asap7/"$top"/min
  /usr/bin/time -a -o "$log_dir/$top.pnr.log" -f "wall %e s, peak %M KiB" \
    $PNR_UNIT_COMMAND PNR_TOP="$top" > "$log_dir/$top.pnr.log" 2>&1 &
  running[$!]=$top
  (( used += $2 ))
  echo "pnr-release: $(date +%T) start $top, $2 GB, $used of $budget GB taken," \
    "$(free -g | awk '/^Mem/ {print $7}') GiB available, log $log_dir/$top.pnr.log"
}

while (( ${#queue[@]} + ${#running[@]} )); do
  # Start every waiting top that fits beside the running ones
  waiting=()
  for entry in "${queue[@]}"; do
    need=${entry#*:}
    if (( ${#running[@]} < jobs && (used + need <= budget || ${#running[@]} == 0) )); then
      start "${entry%:*}" "$need"
    else
      waiting+=("$entry")
    fi
  done
  queue=("${waiting[@]}")

  # Wait for any top to end
  wait -n -p pid
  status=$?
  [[ -n $pid ]] || { echo "pnr-release: FAIL, lost track of the running tops"; exit 1; }
  top=${running[$pid]}
  unset "running[$pid]"
  (( used -= memory[$top] ))
  echo "pnr-release: $(date +%T) end $top, status $status, $(tail -1 "$log_dir/$top.pnr.log")," \
    "$used of $budget GB taken"
  if (( status )); then
    tail -20 "$log_dir/$top.pnr.log" | sed 's/^/    /'
    echo "pnr-release: FAIL, the flow stopped on $top, see $log_dir/$top.pnr.log"
    failed+=("$top")
  fi
done

# Check every top, including those whose flow stopped
$PNR_CHECK_COMMAND PNR_CHECK_TOPS="${tops[*]}" || failed+=(check)
if (( ${#failed[@]} )); then
  echo "pnr-release: FAIL: ${failed[*]}"
  exit 1
fi
echo "pnr-release: PASS, ${#tops[@]} tops"
