#!/usr/bin/env bash
# FDMT subsystem testbench: build once, run one test
# Usage: dv/unit/fdmt/run.sh TEST SEED
set -euo pipefail

test_name=${1:?test name}
seed=${2:-1}

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/${FDMT_VERIF_DIR:-build/fdmt_verif}"
obj="$build/obj"
mkdir -p "$build"
cd "$root"

# Prepare and build under a lock so that parallel runs share one model
(
  flock 9

  # Take the subsystem, the memory manager and the primitives from the small list
  sources=()
  while read -r entry; do
    case "$(basename "$entry")" in
      *_pkg.sv | mfrb_fdmt*.sv | mfrb_mm*.sv | mfrb_ram_*.sv | mfrb_fifo*.sv | mfrb_bank_sel.sv)
        sources+=("$entry") ;;
    esac
  done < <(grep -v -e '^[[:space:]]*$' -e '^[[:space:]]*#' -e '^[[:space:]]*//' rtl/small.f)

  # Add FDMT files that the list does not name yet, packages first
  for file in rtl/mfrb_fdmt*_pkg.sv rtl/mfrb_fdmt*.sv; do
    [ -e "$file" ] || continue
    if [[ " ${sources[*]} " != *" $file "* ]]; then
      echo "note: $file is not in rtl/small.f, added for this build"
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
      mfrb_fifo_chk.sv | mfrb_ram_chk.sv | mfrb_mm_chk.sv | mfrb_fdmt*_chk.sv | mfrb_prim_bind.sv)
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

  # Verilate and compile
  verilator --cc --exe --build -j 2 \
    --assert --x-initial unique --x-assign unique -Wno-fatal \
    --top-module mfrb_fdmt_tb \
    -Mdir "$obj" -o Vmfrb_fdmt_tb \
    -CFLAGS "-std=c++17 -O2 -I$root/dv/tb -I$root/dv/model/fdmt" \
    "${sources[@]}" \
    rtl/lint/verilator.vlt \
    "${checkers[@]}" \
    dv/unit/fdmt/mfrb_fdmt_tb.sv \
    "$root/dv/unit/fdmt/fdmt_tb.cpp" \
    "$root/dv/model/fdmt/fdmt_tables.cpp" \
    "$root/dv/model/fdmt/fdmt_model.cpp" \
    "$root/dv/tb/axi_mem.cpp" \
    > "$build/build.log" 2>&1 || { cat "$build/build.log"; echo "FAIL fdmt_$test_name: build"; exit 2; }

) 9> "$build/.lock"

echo "running fdmt_$test_name seed $seed"
exec "$obj/Vmfrb_fdmt_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +test="$test_name" +seed="$seed" "${@:3}"
