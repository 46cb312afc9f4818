#!/usr/bin/env bash
# Run one SymbiYosys proof
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
name=${1:?proof name}
dir="$root/dv/formal/$name"
out="$root/build/formal/$name"
export TMPDIR=/tmp

command -v sby >/dev/null || { echo "FAIL $name (sby is not on PATH)"; exit 2; }
test -f "$dir/$name.sby" || { echo "FAIL $name (no $name.sby)"; exit 2; }

echo "run_sby: proving $name"
mkdir -p "$root/build/formal"
cd "$dir"
if sby -f --prefix "$out" "$name.sby" > "$out.log" 2>&1 && grep -q "DONE (PASS" "$out.log" &&
  ! grep "DONE (" "$out.log" | grep -qv "DONE (PASS"; then
  tail -n 3 "$out.log"
  echo "PASS $name"
  exit 0
fi
tail -n 20 "$out.log"
echo "FAIL $name"
exit 1
