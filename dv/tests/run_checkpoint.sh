#!/usr/bin/env bash
# Checkpoint and resume on the small harness

set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

test_name=${1:-accept_throughput}
seed=${2:-1}
build=${TOP_VERIF_DIR:-${BUILD:-build}/top_verif}
work=$build/checkpoint_$test_name
case $test_name in
  accept_throughput) options="+warmup=64 +window=1024 +windows=3" ;;
  accept_realtime) options="+pace=500 +warmup=64 +periods=2048" ;;
  *)
    echo "run_checkpoint: no checkpoint run for '$test_name'"
    echo "FAIL checkpoint_$test_name (set-up)"
    exit 2
    ;;
esac

# Take the normal harness, which run_top.sh builds with --savable
echo "run_checkpoint: building the savable harness in $build"
mkdir -p "$build"
if ! flock "$build/.lock" make -s -f dv/tb/tb.mk TOP_VERIF_DIR="$build" TOP_VERIF_SAVABLE=1 top_verif; then
  echo "FAIL checkpoint_$test_name (harness did not build)"
  exit 2
fi
mkdir -p "$work"
rm -f "$work"/*
run() {
  "$build/mfrb_top_test" +test="$test_name" +seed="$seed" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" $options "$@"
}

# Run once unbroken, then stopped at the first checkpoint and resumed
echo "run_checkpoint: $test_name unbroken, $options"
run +dump="$work/unbroken.dump" > "$work/unbroken.log" 2>&1
unbroken=$?
echo "run_checkpoint: $test_name stopped at the first checkpoint"
run +checkpoint="$work/state" +stop_after=1 > "$work/part1.log" 2>&1
part1=$?
echo "run_checkpoint: $test_name resumed"
run +resume="$work/state" +dump="$work/resumed.dump" > "$work/part2.log" 2>&1
part2=$?
echo "run_checkpoint: exit status $unbroken unbroken, $part1 stopped, $part2 resumed"

# Compare the records, the memory image and the lines printed after the resume
status=0
if [ "$unbroken" -ne 0 ] || [ "$part1" -ne 3 ] || [ "$part2" -ne 0 ]; then
  echo "ERROR: expected exit status 0 unbroken, 3 stopped and 0 resumed"
  status=1
fi
if ! cmp "$work/unbroken.dump" "$work/resumed.dump"; then
  echo "ERROR: records or memory image differ after the resume"
  status=1
fi
resumed_at=$(sed -n 's/.*cycle \([0-9]*\): resumed at sample.*/\1/p' "$work/part2.log")
after() {
  sed -E 's/, [0-9]+ cycles a second \([0-9]+ a CPU second\)//' "$1" |
    grep -v "cycles a second\|written to\|resumed" |
    awk -v from="${resumed_at:-0}" 'match($0, /cycle [0-9]+:/) {
      if (substr($0, RSTART + 6, RLENGTH - 7) + 0 > from) print; next } { print }' |
    grep "^\[.*cycle\|^ERROR\|^PASS\|^FAIL"
}
if [ -z "$resumed_at" ]; then
  echo "ERROR: the resumed run did not say where it resumed"
  status=1
elif ! diff <(after "$work/unbroken.log") <(after "$work/part2.log"); then
  echo "ERROR: lines printed after cycle $resumed_at differ"
  status=1
else
  echo "run_checkpoint: $(after "$work/part2.log" | wc -l) lines after cycle $resumed_at equal, $(stat -c %s "$work/resumed.dump") dump bytes equal"
fi
if [ "$status" -eq 0 ]; then
  echo "PASS checkpoint_$test_name"
else
  echo "FAIL checkpoint_$test_name"
fi
exit "$status"
