#!/usr/bin/env bash
# Model-only fidelity run

set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

build=${FIDELITY_DIR:-build/fidelity}
binary=$build/mfrb_fidelity
sources=(dv/fidelity/mfrb_fidelity.cpp dv/fidelity/fidelity_budget.cpp dv/model/*.cpp dv/model/fdmt/fdmt_model.cpp
  dv/model/fdmt/fdmt_tables.cpp dv/model/be/be_model.cpp dv/model/be/be_tables.cpp)

# Rebuild when a source or header is newer than the binary
mkdir -p "$build"
stale=0
if [ ! -x "$binary" ]; then
  stale=1
elif [ -n "$(find dv/fidelity dv/model sw/mfrb_regs.h -newer "$binary" \
  \( -name '*.cpp' -o -name '*.h' \) -print -quit)" ]; then
  stale=1
fi
if [ "$stale" -eq 1 ]; then
  echo "run_fidelity: building $binary"
  if ! g++ -O2 -std=c++17 -Idv/model -Idv/fidelity -o "$binary" "${sources[@]}"; then
    echo "FAIL mfrb_fidelity (did not build)"
    exit 2
  fi
fi

echo "run_fidelity: options: ${*:-none}"
exec "$binary" --out="$build/out" "$@"
