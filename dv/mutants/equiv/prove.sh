#!/usr/bin/env bash
# =============================================================================
# prove.sh : prove a surviving mutant equivalent with eqy
# =============================================================================
#
# Usage: dv/mutants/equiv/prove.sh ID [OUT]
#
# The RTL is copied with and without the mutant to OUT/ID, and ID.eqy in this
# folder compares the two copies there.
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
id=$1
out=${2:-$root/build/mutants/equiv}

work=$out/$id
rm -rf "$work"
mkdir -p "$work"

PYTHONDONTWRITEBYTECODE=1 python3 "$root/dv/mutants/run_mutants.py" --apply "$work" "$id"

cd "$work"
eqy -f -d "$work/eqy" -j 2 "$here/$id.eqy" > "$work/eqy.log" 2>&1 || true
if [ -f "$work/eqy/PASS" ]; then
  echo "$id equivalent"
else
  tail -n 20 "$work/eqy.log"
  echo "$id not proved"
  exit 1
fi
