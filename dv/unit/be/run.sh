#!/usr/bin/env bash
# Back-end testbench: build once, run one test
# Usage: dv/unit/be/run.sh TEST SEED [+cycles=N]
set -euo pipefail

test_name=${1:?test name}
seed=${2:-1}

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/${BE_VERIF_DIR:-build/be_verif}"
obj="$build/obj"
mkdir -p "$build"
cd "$root"

model_sources=(dv/model/be/be_tables.cpp dv/model/be/be_model.cpp dv/model/be/be_sky.cpp)

# Model self-checks and the table package comparison need no RTL
if [ "$test_name" = model ] || [ "$test_name" = tables ]; then
  (
    flock 9
    g++ -std=c++17 -O2 -Wall -o "$build/be_check" dv/model/be/be_check.cpp "${model_sources[@]}" \
      > "$build/check_build.log" 2>&1 || { cat "$build/check_build.log"; echo "FAIL be_$test_name: build"; exit 2; }
  ) 9> "$build/.lock"
  if [ "$test_name" = model ]; then
    exec "$build/be_check" model
  fi
  exec "$build/be_check" tables rtl/cfg
fi

# Prepare and build under a lock so that parallel runs share one model
(
  flock 9

  # Take the back-end units, the output framing, the memory manager and the primitives from the small list
  sources=()
  while read -r entry; do
    case "$(basename "$entry")" in
      *_pkg.sv | mfrb_trial*.sv | mfrb_cluster*.sv | mfrb_cq*.sv | mfrb_cutout*.sv | mfrb_out*.sv | \
        mfrb_mm*.sv | mfrb_ram_*.sv | mfrb_fifo*.sv | mfrb_bank_sel.sv | mfrb_norm_recip.sv)
        sources+=("$entry") ;;
    esac
  done < <(grep -v -e '^[[:space:]]*$' -e '^[[:space:]]*#' -e '^[[:space:]]*//' rtl/small.f)

  # Add back-end files that the list does not name yet, packages first
  for file in rtl/cfg/small/mfrb_box_tab_pkg.sv rtl/mfrb_trial*_pkg.sv rtl/mfrb_cluster*_pkg.sv rtl/mfrb_cq*_pkg.sv rtl/mfrb_cutout*_pkg.sv \
      rtl/mfrb_trial*.sv rtl/mfrb_cluster*.sv rtl/mfrb_cq*.sv rtl/mfrb_cutout*.sv; do
    [ -e "$file" ] || continue
    if [[ " ${sources[*]} " != *" $file "* ]]; then
      echo "note: $file is not in rtl/small.f, added for this build"
      sources+=("$file")
    fi
  done
  for unit in trial cluster cq cutout; do
    if [[ " ${sources[*]} " != *" rtl/mfrb_$unit.sv "* ]]; then
      echo "FAIL be_$test_name: rtl/mfrb_$unit.sv does not exist"
      exit 2
    fi
  done

  # Checkers and binds of the units in the build, from the shared lists
  checkers=()
  while read -r entry; do
    case "$(basename "$entry")" in
      mfrb_fifo_chk.sv | mfrb_ram_chk.sv | mfrb_mm*_chk.sv | mfrb_out_chk.sv | mfrb_trial*_chk.sv | \
        mfrb_cluster*_chk.sv | mfrb_cq*_chk.sv | mfrb_cutout*_chk.sv | mfrb_prim_bind.sv)
        checkers+=("$entry") ;;
    esac
  done < <(grep -v -e '^[[:space:]]*$' -e '^[[:space:]]*#' -e '^[[:space:]]*//' rtl/chk.f)
  awk '/^bind (mfrb_mm|mfrb_out|mfrb_trial|mfrb_cluster|mfrb_cq|mfrb_cutout)[a-z_]* / { keep = 1 } keep { print } /;/ { keep = 0 }' \
    rtl/chk/mfrb_bind.sv > "$build/mfrb_be_binds.sv"

  # Bind back-end checkers that the shared lists do not name yet, if they elaborate
  for file in rtl/chk/mfrb_trial*_chk.sv rtl/chk/mfrb_cluster*_chk.sv rtl/chk/mfrb_cq*_chk.sv rtl/chk/mfrb_cutout*_chk.sv; do
    [ -e "$file" ] || continue
    unit=$(basename "$file" _chk.sv)
    grep -q "^bind $unit " "$build/mfrb_be_binds.sv" && continue
    echo "bind $unit ${unit}_chk u_${unit#mfrb_}_chk (.*);" > "$build/try_bind.sv"
    if verilator --lint-only -Wno-fatal -Wno-lint -Wno-style --top-module mfrb_be_tb "${sources[@]}" \
        rtl/lint/verilator.vlt "${checkers[@]}" "$file" "$build/try_bind.sv" dv/unit/be/mfrb_be_tb.sv \
        > "$build/try_bind.log" 2>&1; then
      echo "note: $file is not in rtl/chk.f, bound for this build"
      [[ " ${checkers[*]} " == *" $file "* ]] || checkers+=("$file")
      cat "$build/try_bind.sv" >> "$build/mfrb_be_binds.sv"
    else
      echo "note: $file is not in rtl/chk.f and does not elaborate with its unit, left out"
    fi
  done
  checkers+=("$build/mfrb_be_binds.sv")

  # Wire the cut-out timeout event once the unit has the port
  defines=()
  if grep -q "dma_ctrl_cutout_timeout" rtl/mfrb_cutout.sv; then
    defines+=(+define+MFRB_BE_TB_CUTOUT_TIMEOUT)
  else
    echo "note: rtl/mfrb_cutout.sv has no dma_ctrl_cutout_timeout port, the timeout event reads 0"
  fi

  # Verilate and compile, the constructors at -O0 because they run once
  verilator --cc --exe --build -j "${MFRB_BUILD_JOBS:-2}" \
    --assert --x-initial unique --x-assign unique -Wno-fatal \
    --top-module mfrb_be_tb \
    "${defines[@]}" \
    -Mdir "$obj" -o Vmfrb_be_tb \
    -CFLAGS "-std=c++17 -I$root/dv/tb -I$root/dv/model/be" \
    -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
    "${sources[@]}" \
    rtl/lint/verilator.vlt \
    "${checkers[@]}" \
    dv/unit/be/mfrb_be_tb.sv \
    "$root/dv/unit/be/be_tb.cpp" \
    "${model_sources[@]/#/$root/}" \
    "$root/dv/tb/axi_mem.cpp" \
    > "$build/build.log" 2>&1 || { cat "$build/build.log"; echo "FAIL be_$test_name: build"; exit 2; }

) 9> "$build/.lock"

echo "running be_$test_name seed $seed"
exec "$obj/Vmfrb_be_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +test="$test_name" +seed="$seed" "${@:3}"
