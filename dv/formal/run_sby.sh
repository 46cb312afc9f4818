#!/usr/bin/env bash
# Run one SymbiYosys proof
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
name=${1:?proof name}
dir="$root/dv/formal/$name"
out_dir="$root/${FORMAL_VERIF_DIR:-build/formal}"
out="$out_dir/$name"
export TMPDIR=/tmp

command -v sby >/dev/null || { echo "FAIL $name (sby is not on PATH)"; exit 2; }
test -f "$dir/$name.sby" || { echo "FAIL $name (no $name.sby)"; exit 2; }

echo "run_sby: proving $name"
mkdir -p "$out_dir"
cd "$dir"
start=$(date +%s)
sby -f -j "${SBY_JOBS:-2}" --prefix "$out" "$name.sby" > "$out.log" 2>&1
status=$?
grep -E "DONE \(|summary: (engine|Elapsed)|Assert failed|Reached cover" "$out.log" | sed 's/^/  /'
echo "run_sby: $name took $(( $(date +%s) - start )) s"

# Fail unless every task reports a pass
if [ "$status" -eq 0 ] && grep -q "DONE (PASS" "$out.log" &&
  ! grep "DONE (" "$out.log" | grep -qv "DONE (PASS"; then
  echo "PASS $name"
  exit 0
fi
if grep -q "DONE (ERROR" "$out.log" || ! grep -q "DONE (" "$out.log"; then
  tail -n 20 "$out.log"
  echo "FAIL $name (proof did not run)"
  exit 2
fi
tail -n 20 "$out.log"
echo "FAIL $name"
exit 1
