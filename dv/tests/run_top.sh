#!/usr/bin/env bash
# Build the top-level harness and run one test

set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

test_name=${1:?test name}
seed=${2:-1}
build=${TOP_VERIF_DIR:-${BUILD:-build}/top_verif}

echo "run_top: building the harness"
if ! make -s -f dv/tb/tb.mk TOP_VERIF_DIR="$build" top_verif; then
  echo "FAIL $test_name (harness did not build)"
  exit 2
fi

echo "run_top: $test_name, seed $seed"
"$build/mfrb_top_test" +test="$test_name" +seed="$seed" +verilator+rand+reset+2 \
  +verilator+seed+"$seed"
