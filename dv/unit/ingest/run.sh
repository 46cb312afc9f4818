#!/usr/bin/env bash
# Build and run the ingest FIFO testbench
# Usage: dv/unit/ingest/run.sh flop|macro SEED

set -u
variant=${1:-flop}
seed=${2:-1}
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${INGEST_VERIF_DIR:-${BUILD:-build}/ingest_verif}/$variant
cd "$root"
case "$build" in
  /*) ;;
  *) build="$root/$build" ;;
esac
mkdir -p "$build"

macro_args=()
if [ "$variant" = macro ]; then
  macro_args=(+define+MFRB_ASAP7_MACROS rtl/macro/*.sv)
fi

echo "ingest_fifo: building the $variant variant in ${build#"$root"/}"
if ! verilator --binary --timing --assert -Wall --x-initial unique --x-assign unique \
  --build-jobs "${MFRB_BUILD_JOBS:-2}" --top-module mfrb_ingest_fifo_tb --Mdir "$build/obj" -o "$build/ingest_fifo_tb" \
  rtl/lint/verilator.vlt dv/unit/ingest/ingest.vlt "${macro_args[@]}" -f dv/unit/ingest/ingest.f \
  > "$build/build.log" 2>&1; then
  tail -40 "$build/build.log"
  echo "FAIL ingest_fifo (testbench did not build)"
  exit 2
fi

echo "ingest_fifo: running seed $seed"
log="$build/run_$seed.log"
timeout 600 "$build/ingest_fifo_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" | tee "$log"
if grep -q "^ingest_fifo: PASS" "$log"; then
  echo "PASS ingest_fifo $variant"
  exit 0
fi
echo "FAIL ingest_fifo $variant"
exit 1
