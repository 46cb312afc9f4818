#!/usr/bin/env bash
# FDMT subsystem testbench: build once, run one test
# Usage: [FDMT_CONFIG=small|full4|full] [FDMT_VIEW=flop|macro] dv/unit/fdmt/run.sh TEST SEED [+args]
set -euo pipefail

test_name=${1:?test name}
seed=${2:-1}
config=${FDMT_CONFIG:-small}
view=${FDMT_VIEW:-flop}

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/${FDMT_VERIF_DIR:-build/fdmt_verif}"
cd "$root"

# Pick the file list and the beam count of the configuration
case "$config" in
  small | full4) beams=4 ;;
  full) beams=32 ;;
  *)
    echo "FAIL fdmt_$test_name: unknown configuration $config"
    exit 2
    ;;
esac
list="rtl/$config.f"

# Compile the constructors at -O0, because they run once
make_opt=(-MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2")
threads=1
if [ "$config" != small ]; then
  build="$build/$config"

  # Compile the full-size evaluation at -O2 and the constructors at -O1, and
  # run it on FDMT_THREADS threads (4 unless set)
  make_opt=(-MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2")
  threads=${FDMT_THREADS:-4}
  if [ "$threads" -gt 1 ]; then
    build="${build}_t$threads"
  fi
fi
thread_opt=()
if [ "$threads" -gt 1 ]; then
  thread_opt=(--threads "$threads")
fi

# Build the macro view apart, with the ASAP7 macro models in place of the flop arrays
view_opt=()
case "$view" in
  flop) ;;
  macro)
    build="$build/macro"
    view_opt=(+define+MFRB_ASAP7_MACROS)
    for file in rtl/macro/*.sv; do
      [ -e "$file" ] && view_opt+=("$file")
    done
    if [ ${#view_opt[@]} -eq 1 ]; then
      echo "FAIL fdmt_$test_name: no macro models in rtl/macro"
      exit 2
    fi
    ;;
  *)
    echo "FAIL fdmt_$test_name: unknown view $view"
    exit 2
    ;;
esac
obj="$build/obj"
mkdir -p "$build"

# Prepare and build under a lock so that parallel runs share one model
(
  flock 9

  # Take the subsystem, the memory manager and the primitives from the list
  sources=()
  while read -r entry; do
    case "$(basename "$entry")" in
      *_pkg.sv | mfrb_fdmt*.sv | mfrb_mm*.sv | mfrb_ram_*.sv | mfrb_fifo*.sv | mfrb_bank_sel.sv)
        sources+=("$entry") ;;
    esac
  done < <(grep -v -e '^[[:space:]]*$' -e '^[[:space:]]*#' -e '^[[:space:]]*//' "$list")

  # Add FDMT files that the list does not name yet, packages first
  for file in rtl/mfrb_fdmt*_pkg.sv rtl/mfrb_fdmt*.sv; do
    [ -e "$file" ] || continue
    if [[ " ${sources[*]} " != *" $file "* ]]; then
      echo "note: $file is not in $list, added for this build"
      sources+=("$file")
    fi
  done
  if [[ " ${sources[*]} " != *" rtl/mfrb_fdmt.sv "* ]]; then
    echo "FAIL fdmt_$test_name: rtl/mfrb_fdmt.sv does not exist"
    exit 2
  fi

  # Checkers and binds of the units in the build, from the shared lists
  checkers=()
  while read -r entry; do
    case "$(basename "$entry")" in
      mfrb_fifo_chk.sv | mfrb_ram_chk.sv | mfrb_mm*_chk.sv | mfrb_fdmt*_chk.sv | mfrb_prim_bind.sv)
        checkers+=("$entry") ;;
    esac
  done < <(grep -v -e '^[[:space:]]*$' -e '^[[:space:]]*#' -e '^[[:space:]]*//' rtl/chk.f)
  awk '/^bind (mfrb_mm|mfrb_fdmt)[a-z_]* / { keep = 1 } keep { print } /;/ { keep = 0 }' \
    rtl/chk/mfrb_bind.sv > "$build/mfrb_fdmt_binds.sv"

  # Bind FDMT checkers that the shared lists do not name yet, if they elaborate
  for file in rtl/chk/mfrb_fdmt*_chk.sv; do
    [ -e "$file" ] || continue
    unit=$(basename "$file" _chk.sv)
    grep -q "^bind $unit " "$build/mfrb_fdmt_binds.sv" && continue
    echo "bind $unit ${unit}_chk u_${unit#mfrb_}_chk (.*);" > "$build/try_bind.sv"
    if verilator --lint-only -Wno-fatal -Wno-lint -Wno-style --top-module mfrb_fdmt "${sources[@]}" \
        rtl/lint/verilator.vlt "${checkers[@]}" "$file" "$build/try_bind.sv" > "$build/try_bind.log" 2>&1; then
      echo "note: $file is not in rtl/chk.f, bound for this build"
      [[ " ${checkers[*]} " == *" $file "* ]] || checkers+=("$file")
      cat "$build/try_bind.sv" >> "$build/mfrb_fdmt_binds.sv"
    else
      echo "note: $file is not in rtl/chk.f and does not elaborate with its unit, left out"
    fi
  done
  checkers+=("$build/mfrb_fdmt_binds.sv")

  # Bind the row order checker at the FDMT output
  if [ -e rtl/chk/mfrb_row_order_chk.sv ]; then
    [[ " ${checkers[*]} " == *" rtl/chk/mfrb_row_order_chk.sv "* ]] || checkers+=(rtl/chk/mfrb_row_order_chk.sv)
    checkers+=(dv/unit/fdmt/mfrb_fdmt_order_bind.sv)
  else
    echo "note: rtl/chk/mfrb_row_order_chk.sv does not exist, rows are order-checked in C++ only"
  fi

  # Start again from clean objects when the build options change
  options="${make_opt[*]} ${thread_opt[*]}"
  if [ "$(cat "$build/options.txt" 2>/dev/null)" != "$options" ]; then
    rm -rf "$obj"
    echo "$options" > "$build/options.txt"
  fi

  # Verilate and compile
  verilator --cc --exe --build -j "${MFRB_BUILD_JOBS:-2}" "${thread_opt[@]}" \
    --assert --x-initial unique --x-assign unique -Wno-fatal \
    --top-module mfrb_fdmt_tb \
    -Mdir "$obj" -o Vmfrb_fdmt_tb \
    -CFLAGS "-std=c++17 -I$root/dv/tb -I$root/dv/model/fdmt -DMFRB_TB_CONFIG=\\\"$config\\\" -DMFRB_TB_BEAMS=$beams" \
    "${make_opt[@]}" \
    "${view_opt[@]}" \
    "${sources[@]}" \
    rtl/lint/verilator.vlt \
    "${checkers[@]}" \
    dv/unit/fdmt/mfrb_fdmt_stage_probe.sv \
    dv/unit/fdmt/mfrb_fdmt_stage_bind.sv \
    dv/unit/fdmt/mfrb_fdmt_tb.sv \
    "$root/dv/unit/fdmt/fdmt_tb.cpp" \
    "$root/dv/model/fdmt/fdmt_tables.cpp" \
    "$root/dv/model/fdmt/fdmt_model.cpp" \
    "$root/dv/tb/axi_mem.cpp" \
    > "$build/build.log" 2>&1 || { cat "$build/build.log"; echo "FAIL fdmt_$test_name: build"; exit 2; }

) 9> "$build/.lock"

echo "running fdmt_$test_name seed $seed, $config configuration, $view view, $threads threads"
exec "$obj/Vmfrb_fdmt_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +test="$test_name" +seed="$seed" +out="$build" "${@:3}"
