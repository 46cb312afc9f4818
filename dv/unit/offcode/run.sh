#!/usr/bin/env bash
# Build and run the companded code testbench
# Usage: dv/unit/offcode/run.sh ring|plane SEED
set -u

test_name=${1:?test name}
seed=${2:-1}
root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/${OFFCODE_VERIF_DIR:-${BUILD:-build}/offcode}"
cd "$root"
mkdir -p "$build"

# Full-configuration packages, so the words have the widths of the full engine
sources=(rtl/cfg/full/mfrb_cfg_pkg.sv rtl/cfg/full/mfrb_fdmt_tab_pkg.sv rtl/cfg/full/mfrb_box_tab_pkg.sv
  rtl/mfrb_pkg.sv rtl/mfrb_fdmt_off_pkg.sv rtl/mfrb_trial_pkg.sv rtl/mfrb_fdmt_off_code.sv
  dv/unit/offcode/mfrb_offcode_tb.sv)

# Write the expectations and build under a lock, so that parallel runs share them
(
  flock 9
  echo "offcode: expectations from the NumPy reference in ${build#"$root"/}"
  python3 dv/unit/offcode/expect.py "$build/expect" || { echo "FAIL offcode_$test_name: expectations"; exit 2; }
  echo "offcode: building in ${build#"$root"/}"
  verilator --binary --timing --assert -Wall -Wno-fatal --x-initial unique --x-assign unique \
    --build-jobs "${MFRB_BUILD_JOBS:-2}" --top-module mfrb_offcode_tb --Mdir "$build/obj" -o offcode_tb \
    rtl/lint/verilator.vlt "${sources[@]}" > "$build/build.log" 2>&1 ||
    { tail -40 "$build/build.log"; echo "FAIL offcode_$test_name: build"; exit 2; }
) 9> "$build/.lock" || exit 2

echo "offcode: running $test_name seed $seed"
log="$build/${test_name}_$seed.log"
timeout 600 "$build/obj/offcode_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +test="$test_name" +seed="$seed" +expect="$build/expect" | tee "$log"
if grep -q "^offcode: PASS $test_name" "$log"; then
  echo "PASS offcode_$test_name"
  exit 0
fi
echo "FAIL offcode_$test_name"
exit 1
