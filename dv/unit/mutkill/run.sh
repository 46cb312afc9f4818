#!/usr/bin/env bash
# Corner-case testbenches: build once, run one test
# Usage: dv/unit/mutkill/run.sh TEST SEED
set -euo pipefail

test_name=${1:?test name}
seed=${2:-1}

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/${MUTKILL_VERIF_DIR:-build/mutkill}"
cd "$root"

# Pick the testbench of the test
common=(rtl/cfg/small/mfrb_cfg_pkg.sv rtl/mfrb_pkg.sv)
case "$test_name" in
  arb_turn | wr_done_reset)
    bench=mm_corner
    sources=("${common[@]}" rtl/mfrb_ram_*.sv rtl/mfrb_fifo*.sv rtl/mfrb_mm_arb.sv rtl/mfrb_mm_wr_done.sv
      rtl/chk/mfrb_fifo_chk.sv rtl/chk/mfrb_ram_chk.sv rtl/chk/mfrb_prim_bind.sv) ;;
  bank_retire | reset_wrap)
    bench=ctrl_corner
    sources=("${common[@]}" rtl/mfrb_reg_pkg.sv rtl/mfrb_ctrl*.sv rtl/mfrb_bank_sel.sv rtl/chk/mfrb_ctrl_chk.sv
      "$build/ctrl_bind.sv") ;;
  table_swap)
    bench=cluster_corner
    sources=("${common[@]}" rtl/mfrb_cluster_pkg.sv rtl/mfrb_ram_*.sv rtl/mfrb_fifo*.sv)
    for file in rtl/mfrb_cluster*.sv; do
      [[ "$file" == *_pkg.sv ]] || sources+=("$file")
    done
    sources+=(rtl/chk/mfrb_fifo_chk.sv rtl/chk/mfrb_ram_chk.sv rtl/chk/mfrb_prim_bind.sv
      rtl/chk/mfrb_cluster_chk.sv "$build/cluster_bind.sv") ;;
  restart_twice)
    bench=reader_corner
    sources=("${common[@]}" rtl/cfg/small/mfrb_fdmt_tab_pkg.sv rtl/mfrb_ram_*.sv rtl/mfrb_fifo*.sv
      rtl/mfrb_fdmt_reader.sv rtl/chk/mfrb_fifo_chk.sv rtl/chk/mfrb_ram_chk.sv rtl/chk/mfrb_prim_bind.sv
      rtl/chk/mfrb_fdmt_reader_chk.sv "$build/reader_bind.sv") ;;
  *)
    echo "FAIL $test_name: no such corner-case test"
    exit 2 ;;
esac
obj="$build/$bench"
mkdir -p "$obj"

# Build under a lock so that parallel runs share one binary
(
  flock 9
  echo "mutkill: building mfrb_${bench}_tb in ${obj#"$root"/}"
  grep "^bind mfrb_ctrl " rtl/chk/mfrb_bind.sv > "$build/ctrl_bind.sv"
  grep "^bind mfrb_fdmt_reader " rtl/chk/mfrb_bind.sv > "$build/reader_bind.sv"
  awk '/^bind mfrb_cluster / { keep = 1 } keep { print } /;/ { keep = 0 }' rtl/chk/mfrb_bind.sv \
    > "$build/cluster_bind.sv"
  verilator --binary --timing --assert --build-jobs "${MFRB_BUILD_JOBS:-2}" \
    --x-initial unique --x-assign unique -Wno-fatal \
    --top-module "mfrb_${bench}_tb" \
    --Mdir "$obj" -o "${bench}_tb" \
    rtl/lint/verilator.vlt \
    "${sources[@]}" \
    "dv/unit/mutkill/mfrb_${bench}_tb.sv" \
    > "$obj/build.log" 2>&1 || { cat "$obj/build.log"; echo "FAIL ${bench}_$test_name: build"; exit 2; }
) 9> "$build/.lock"

echo "mutkill: running ${bench}_$test_name seed $seed"
exec "$obj/${bench}_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +test="$test_name" +seed="$seed"
