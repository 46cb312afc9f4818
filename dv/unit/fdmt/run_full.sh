#!/usr/bin/env bash
# FDMT runs at full size, outside the CI test groups
# Usage: dv/unit/fdmt/run_full.sh [SEED]
set -uo pipefail

seed=${1:-1}
root=$(cd "$(dirname "$0")/../../.." && pwd)

echo "fdmt_full: full-table rows with every ring wrapped, full4 configuration"
FDMT_CONFIG=full4 timeout 3600 "$root/dv/unit/fdmt/run.sh" full_rows "$seed" +wrap=all
rows=$?

echo "fdmt_full: busy cycles and memory beats per period at 32 beams, every ring wrapped, full configuration"
FDMT_CONFIG=full timeout 21600 "$root/dv/unit/fdmt/run.sh" load "$seed"
load=$?

# Report a build error ahead of a failure
status=0
if [ "$rows" -eq 2 ] || [ "$load" -eq 2 ]; then
  status=2
elif [ "$rows" -ne 0 ] || [ "$load" -ne 0 ]; then
  status=1
fi
echo "fdmt_full: full_rows exit $rows, load exit $load"
exit "$status"
