#!/usr/bin/env bash
# Build the top-level harness and run one test

set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

test_name=${1:?test name}
seed=${2:-1}
build=${TOP_VERIF_DIR:-${BUILD:-build}/top_verif}
savable=${TOP_VERIF_SAVABLE:-1}

# Build with --savable, so that run_checkpoint.sh shares this build. The lock
# keeps two groups that start together from building into one folder at once.
echo "run_top: building the harness"
mkdir -p "$build"
if ! flock "$build/.lock" make -s -f dv/tb/tb.mk TOP_VERIF_DIR="$build" TOP_VERIF_SAVABLE="$savable" top_verif; then
  echo "FAIL $test_name (harness did not build)"
  exit 2
fi

echo "run_top: $test_name, seed $seed"
"$build/mfrb_top_test" +test="$test_name" +seed="$seed" +verilator+rand+reset+2 \
  +verilator+seed+"$seed"
