#!/usr/bin/env bash
# Trial context testbench: build once, run one test
# Usage: dv/unit/trial/run.sh TEST SEED
set -euo pipefail

test_name=${1:?test name}
seed=${2:-1}

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/${TRIAL_VERIF_DIR:-build/trial_verif}"
obj="$build/obj"
mkdir -p "$obj"
cd "$root"

# Take the context unit, its gap queue and its primitives in the small configuration
sources=(rtl/cfg/small/mfrb_cfg_pkg.sv rtl/cfg/small/mfrb_box_tab_pkg.sv rtl/mfrb_pkg.sv rtl/mfrb_trial_pkg.sv
  rtl/mfrb_ram_1r1w.sv rtl/mfrb_bank_sel.sv rtl/mfrb_trial_gap.sv rtl/mfrb_trial_ctx.sv)

# Build under a lock so that parallel runs share one binary
(
  flock 9
  echo "trial_ctx: building mfrb_trial_ctx_tb in ${obj#"$root"/}"
  verilator --binary --timing --assert --build-jobs "${MFRB_BUILD_JOBS:-2}" \
    --x-initial unique --x-assign unique -Wno-fatal \
    --top-module mfrb_trial_ctx_tb \
    --Mdir "$obj" -o trial_ctx_tb \
    rtl/lint/verilator.vlt \
    "${sources[@]}" \
    dv/unit/trial/mfrb_trial_ctx_tb.sv \
    > "$obj/build.log" 2>&1 || { cat "$obj/build.log"; echo "FAIL trial_ctx_$test_name: build"; exit 2; }
) 9> "$build/.lock"

echo "trial_ctx: running $test_name seed $seed"
exec "$obj/trial_ctx_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" +test="$test_name" +seed="$seed"
