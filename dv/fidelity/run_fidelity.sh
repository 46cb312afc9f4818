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

# Take --parts=N for this script and pass the rest on
parts=1
config=full4
seed=1
sky=clear
out=$build/out
options=()
for arg in "$@"; do
  case $arg in
    --parts=*) parts=${arg#--parts=} ;;
    --config=*) config=${arg#--config=}; options+=("$arg") ;;
    --seed=*) seed=${arg#--seed=}; options+=("$arg") ;;
    --sky=*) sky=${arg#--sky=}; options+=("$arg") ;;
    --out=*) out=${arg#--out=}; options+=("$arg") ;;
    *) options+=("$arg") ;;
  esac
done
if ! [[ $parts =~ ^[1-9][0-9]*$ ]]; then
  echo "FAIL mfrb_fidelity (cannot read --parts=$parts)"
  exit 2
fi

echo "run_fidelity: options: ${*:-none}"
if [ "$parts" -eq 1 ]; then
  exec "$binary" --out="$build/out" "${options[@]}"
fi

# Run the parts side by side, each with its own log
stem=$out/survey_${config}_${seed}
[ "$sky" = dense ] && stem=${stem}_dense
mkdir -p "$out"
pids=()
for ((part = 0; part < parts; part++)); do
  log=${stem}_part${part}of${parts}.log
  echo "run_fidelity: part $part of $parts, log in $log"
  "$binary" --out="$build/out" "${options[@]}" --part="$part/$parts" >"$log" 2>&1 &
  pids+=($!)
done

# Wait for every part; a part that failed to set up fails the survey
broken=0
for ((part = 0; part < parts; part++)); do
  wait "${pids[$part]}"
  status=$?
  echo "run_fidelity: part $part of $parts ended with status $status: $(grep -E '^(PASS|FAIL)' \
    "${stem}_part${part}of${parts}.log" | tail -1)"
  [ "$status" -gt 1 ] && broken=1
done
if [ "$broken" -eq 1 ]; then
  echo "FAIL mfrb_fidelity (a part did not finish, see its log)"
  exit 2
fi
python3 dv/fidelity/merge_survey.py "$stem" --parts="$parts"
