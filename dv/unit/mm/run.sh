#!/usr/bin/env bash
# Memory manager testbench: build once, run one test
# Usage: dv/unit/mm/run.sh TEST SEED
set -euo pipefail

test_name=${1:?test name}
seed=${2:-1}

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/${MM_VERIF_DIR:-build/mm_verif}"
obj="$build/obj"
mkdir -p "$build"

# Build under a lock so that parallel runs share one model
(
  flock 9
  verilator --cc --exe --build -j "${MFRB_BUILD_JOBS:-2}" \
    --assert --x-initial unique \
    --top-module mfrb_mm_tb \
    -Mdir "$obj" -o Vmfrb_mm_tb \
    -CFLAGS "-std=c++17 -I$root/dv/tb" \
    -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
    "$root/rtl/cfg/small/mfrb_cfg_pkg.sv" \
    "$root/rtl/mfrb_pkg.sv" \
    "$root/rtl/mfrb_reg_pkg.sv" \
    "$root"/rtl/mfrb_ram_*.sv \
    "$root"/rtl/mfrb_fifo*.sv \
    "$root"/rtl/mfrb_mm*.sv \
    "$root/rtl/lint/verilator.vlt" \
    "$root/dv/unit/mm/mm.vlt" \
    "$root"/rtl/chk/mfrb_fifo_chk.sv \
    "$root"/rtl/chk/mfrb_ram_chk.sv \
    $(ls "$root"/rtl/chk/mfrb_mm*_chk.sv 2>/dev/null) \
    "$root/rtl/chk/mfrb_prim_bind.sv" \
    "$root/dv/unit/mm/mfrb_mm_tb.sv" \
    "$root/dv/unit/mm/mm_tb.cpp" \
    "$root/dv/tb/axi_mem.cpp" \
    > "$build/build.log" 2>&1 || { cat "$build/build.log"; exit 2; }
) 9> "$build/.lock"

echo "running mm_$test_name seed $seed"
exec "$obj/Vmfrb_mm_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +test="$test_name" +seed="$seed"
