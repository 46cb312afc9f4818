#!/usr/bin/env bash
# Full-size harness build and run

set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

config=${1:?configuration: full4 or full}
test_name=${2:?test name}
seed=${3:-1}
shift $(( $# < 3 ? $# : 3 ))

case $config in
  full4)
    list=rtl/full4.f
    defs=-DMFRB_TB_FULL4
    ;;
  full)
    list=rtl/full.f
    defs=-DMFRB_TB_FULL
    ;;
  *)
    echo "run_full_top: unknown configuration '$config'"
    echo "FAIL $test_name (set-up)"
    exit 2
    ;;
esac
threads=${TOP_VERIF_THREADS:-4}
build_default=build/top_$config
if [ "$threads" -gt 1 ]; then
  build_default=build/top_${config}_t$threads
fi
build=${TOP_VERIF_DIR:-$build_default}
jobs=${TOP_VERIF_JOBS:-2}
savable=${TOP_VERIF_SAVABLE:-1}
limit=${FULL_TIMEOUT:-86400}

# Compile the model's evaluation at -O2 and its constructors at -O1, because
# -O2 on the constructors costs build time and no run time
opt=${TOP_VERIF_FAST_OPT:--O2}
makeflags="OPT_FAST=$opt OPT_SLOW=-O1 OPT_GLOBAL=$opt"

# Build the harness for this configuration
echo "run_full_top: building the $config harness in $build, $threads simulation threads, $opt, savable $savable"
if ! make -s -f dv/tb/tb.mk TOP_VERIF_DIR="$build" TOP_VERIF_LIST="$list" \
  TOP_VERIF_DEFS="$defs" TOP_VERIF_JOBS="$jobs" TOP_VERIF_THREADS="$threads" \
  TOP_VERIF_SAVABLE="$savable" TOP_VERIF_OPT= TOP_VERIF_MAKEFLAGS="$makeflags" top_verif; then
  echo "FAIL $test_name (harness did not build)"
  exit 2
fi

# Run one test, stopping it at the time limit
echo "run_full_top: $test_name on $config, seed $seed, limit $limit s, options: ${*:-none}"
timeout "$limit" "$build/mfrb_top_test" +test="$test_name" +seed="$seed" \
  +verilator+rand+reset+2 +verilator+seed+"$seed" "$@"
status=$?
if [ "$status" -eq 124 ]; then
  echo "FAIL $test_name (stopped at the limit of $limit s)"
  exit 1
fi
exit "$status"
