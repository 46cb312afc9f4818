#!/usr/bin/env bash
# Build and run the ring writer testbench at 1,024 channels
# Usage: dv/unit/ringwr/run.sh SEED [ITEMS] [CASE]
set -u

seed=${1:-1}
items=${2:-2000}
test_case=${3:-random}
root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/${RINGWR_VERIF_DIR:-${BUILD:-build}/ringwr}"
cd "$root"
mkdir -p "$build"

# Four beams of the full configuration keep the build small
sources=(rtl/cfg/full4/mfrb_cfg_pkg.sv rtl/cfg/full/mfrb_fdmt_tab_pkg.sv rtl/mfrb_pkg.sv rtl/mfrb_ram_1r1w.sv rtl/mfrb_fifo.sv
  rtl/mfrb_fifo_ram.sv rtl/mfrb_ring_pack.sv rtl/mfrb_ring_fill.sv rtl/mfrb_ring_gapq.sv
  rtl/mfrb_ring_issue.sv
  rtl/mfrb_ring_track.sv rtl/mfrb_ring_writer.sv
  rtl/chk/mfrb_fifo_chk.sv rtl/chk/mfrb_ram_chk.sv rtl/chk/mfrb_prim_bind.sv
  rtl/chk/mfrb_ring_writer_chk.sv rtl/chk/mfrb_ring_pack_chk.sv rtl/chk/mfrb_ring_issue_chk.sv
  rtl/chk/mfrb_ring_track_chk.sv
  "$build/ring_bind.sv"
  dv/unit/ringwr/mfrb_ringwr_tb.sv)

# Build under a lock so that parallel runs share one binary
(
  flock 9
  echo "ringwr: building in ${build#"$root"/}"

  # Take the ring checker binds from the shared bind file
  awk '/^bind mfrb_ring_(writer|pack|issue|track) /{keep = 1} keep {print} keep && /;$/{keep = 0}' \
    rtl/chk/mfrb_bind.sv > "$build/ring_bind.sv"
  if [ "$(grep -c '^bind' "$build/ring_bind.sv")" -ne 4 ]; then
    echo "FAIL ringwr: the ring checker binds are not in rtl/chk/mfrb_bind.sv"
    exit 2
  fi
  verilator --binary --timing --assert -Wall -Wno-fatal --x-initial unique --x-assign unique \
    --build-jobs "${MFRB_BUILD_JOBS:-2}" --top-module mfrb_ringwr_tb --Mdir "$build/obj" -o ringwr_tb \
    rtl/lint/verilator.vlt dv/unit/ringwr/coverage.vlt "${sources[@]}" > "$build/build.log" 2>&1 ||
    { tail -40 "$build/build.log"; echo "FAIL ringwr: build"; exit 2; }
) 9> "$build/.lock" || exit 2

echo "ringwr: running case $test_case, seed $seed"
log="$build/run_${test_case}_$seed.log"
timeout 900 "$build/obj/ringwr_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +seed="$seed" +items="$items" +case="$test_case" | tee "$log"
if grep -q "^ringwr: PASS" "$log"; then
  echo "PASS ringwr $test_case seed $seed"
  exit 0
fi
echo "FAIL ringwr $test_case seed $seed"
exit 1
