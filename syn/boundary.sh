#!/usr/bin/env bash
# Unit-boundary check of the product: boundary.sh TOP OUTDIR FILE_LIST TABLE
set -uo pipefail

top=$1
out=$2
list=$3
table=$4
here=$(dirname "$0")
source "$(dirname "$0")/macro_libs.sh"

export TMPDIR=/tmp
mkdir -p "$out"

for tool in yosys python3; do
  if ! command -v "$tool" >/dev/null; then
    echo "boundary: $tool not found on PATH"
    exit 1
  fi
done
for file in "$list" "$table"; do
  if [ ! -f "$file" ]; then
    echo "boundary: missing $file"
    exit 1
  fi
done

libs=$(macro_libs boundary) || exit 1
export BOUNDARY_LIBS=$(echo $libs)
export BOUNDARY_FILES=$(grep -v '^\s*$' "$list" | tr '\n' ' ')

query() {
  rm -rf "$out/$2"
  mkdir -p "$out/$2"
  BOUNDARY_MODE=$1 BOUNDARY_UNIT=$2 BOUNDARY_OUT=$out/$2 BOUNDARY_OPTIONS=$3 \
    yosys -q -l "$out/$2/yosys.log" -c "$here/boundary.tcl" >"$out/$2/stdout.log" 2>&1
  if [ $? -ne 0 ]; then
    echo "boundary: cannot read $2, see $out/$2/yosys.log"
    grep -iE 'error' "$out/$2/yosys.log" | head -n 10
    return 1
  fi
}

# Two paths show every connection pattern between the units
query top "$top" "-G CFG='{paths:2,carriers:4,generators:6,pulse_taps:255,branches:8,lut_bins:128,coeffs:32,capture_depth:8192,memory_depth:16,rx_chains:1}" || exit 1
units=$(python3 "$here/boundary.py" units "$out/$top/top.json") || exit 1

status=0
for unit in $units; do
  query unit "$unit" "" || status=1
done

python3 "$here/boundary.py" check "$out/$top/top.json" --table "$table" --results "$out" ||
  status=1
exit $status
