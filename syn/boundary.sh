#!/usr/bin/env bash
# Unit-boundary check of the product: boundary.sh TOP OUTDIR FILE_LIST TABLE
set -uo pipefail

top=$1
out=$2
list=$3
table=$4
here=$(dirname "$0")
source "$here/boundary_read.sh"

export TMPDIR=/tmp
mkdir -p "$out"
boundary_inputs boundary: boundary "$list" "$table" || exit 1

query() {
  boundary_query boundary: "$1" "$2" "$out/$2" "$3"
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
