#!/usr/bin/env bash
# Cluster unit testbench: build once, run one test
# Usage: dv/unit/cluster/run.sh TEST SEED
set -euo pipefail

test_name=${1:?test name}
seed=${2:-1}

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/${CLUSTER_VERIF_DIR:-build/cluster_verif}"
obj="$build/obj"
mkdir -p "$obj"
cd "$root"

# Take the unit, its primitives and its checker from the small list
sources=(rtl/cfg/small/mfrb_cfg_pkg.sv rtl/mfrb_pkg.sv rtl/mfrb_cluster_pkg.sv rtl/mfrb_ram_*.sv rtl/mfrb_fifo*.sv)
for file in rtl/mfrb_cluster*.sv; do
  [[ "$file" == *_pkg.sv ]] || sources+=("$file")
done
checkers=(rtl/chk/mfrb_fifo_chk.sv rtl/chk/mfrb_ram_chk.sv rtl/chk/mfrb_prim_bind.sv rtl/chk/mfrb_cluster_chk.sv
  "$build/cluster_bind.sv")

# Build under a lock so that parallel runs share one binary
(
  flock 9
  echo "cluster: building mfrb_cluster_tb in ${obj#"$root"/}"
  awk '/^bind mfrb_cluster / { keep = 1 } keep { print } /;/ { keep = 0 }' rtl/chk/mfrb_bind.sv \
    > "$build/cluster_bind.sv"
  verilator --binary --timing --assert --build-jobs "${MFRB_BUILD_JOBS:-2}" \
    --x-initial unique --x-assign unique -Wno-fatal \
    --top-module mfrb_cluster_tb \
    --Mdir "$obj" -o cluster_tb \
    rtl/lint/verilator.vlt \
    "${sources[@]}" \
    "${checkers[@]}" \
    dv/unit/cluster/mfrb_cluster_tb.sv \
    > "$obj/build.log" 2>&1 || { cat "$obj/build.log"; echo "FAIL cluster_$test_name: build"; exit 2; }
) 9> "$build/.lock"

echo "cluster: running $test_name seed $seed"
exec "$obj/cluster_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" +test="$test_name" +seed="$seed"
