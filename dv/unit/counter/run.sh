#!/usr/bin/env bash
# Build and run the saturating counter testbench
# Usage: dv/unit/counter/run.sh SEED

set -u
seed=${1:-1}
root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/${COUNTER_VERIF_DIR:-${BUILD:-build}/counter_verif}"
cd "$root"
mkdir -p "$build"

echo "counter: building in ${build#"$root"/}"
if ! verilator --binary --timing --assert -Wall -Wno-fatal --x-initial unique --x-assign unique \
  --build-jobs "${MFRB_BUILD_JOBS:-2}" --top-module mfrb_counter_tb --Mdir "$build/obj" -o "$build/counter_tb" \
  rtl/mfrb_ctrl_counter.sv dv/unit/counter/mfrb_counter_tb.sv > "$build/build.log" 2>&1; then
  tail -40 "$build/build.log"
  echo "FAIL counter (testbench did not build)"
  exit 2
fi

echo "counter: running seed $seed"
log="$build/run_$seed.log"
timeout 300 "$build/counter_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" | tee "$log"
if grep -q "^counter: PASS" "$log"; then
  echo "PASS counter"
  exit 0
fi
echo "FAIL counter"
exit 1
