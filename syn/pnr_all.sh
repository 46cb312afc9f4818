#!/usr/bin/env bash
# Layout of every unit

set -u

# Read the log folder, the job count and the entries (unit:config[:NAME=VALUE,...])
out_dir=$1
jobs=$2
shift 2
mkdir -p "$out_dir"
summary=$out_dir/summary.txt
: > "$summary"

# Lay out one entry and record its outcome
run_entry() {
  local entry=$1 out_dir=$2
  local unit config params tag log start status
  IFS=: read -r unit config params <<< "$entry"
  params=${params:-}
  params=${params//,/ }
  params=${params//=/ }
  tag=${entry//[:=,]/-}
  log=$out_dir/$tag.log
  start=$(date +%s)
  echo "pnr: starting $unit at $config${params:+ with $params}, log $log"
  if make --no-print-directory pnr UNIT="$unit" CONFIG="$config" PARAMS="$params" > "$log" 2>&1; then
    status=PASS
  else
    status=FAIL
  fi
  local minutes=$(( ($(date +%s) - start) / 60 ))
  local reason
  reason=$(grep -E '^pnr: FAIL|^route_sta: FAIL|Error|error:' "$log" | head -1)
  echo "$status $entry $minutes min ${reason:-}" >> "$out_dir/summary.txt"
  echo "pnr: $status $unit at $config${params:+ with $params} after $minutes min"
}
export -f run_entry

printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_entry "$1" "$2"' _ {} "$out_dir"

# Print every outcome in the order given
echo "pnr: outcome of every layout"
status=0
for entry in "$@"; do
  line=$(grep -F " $entry " "$summary" | head -1)
  if [[ -z $line ]]; then
    echo "FAIL $entry (no outcome recorded)"
    status=1
  else
    echo "$line"
    [[ $line == PASS* ]] || status=1
  fi
done
if (( status )); then
  echo "pnr: FAIL, not every layout passed"
fi
exit $status
