#!/usr/bin/env bash
# Top netlist for make joint-timing: joint.sh TOP OUTDIR FILE_LIST TABLE BUILD
set -uo pipefail

top=$1
out=$2
list=$3
table=$4
build=$5
here=$(dirname "$0")
source "$here/boundary_read.sh"

export TMPDIR=/tmp
rm -rf "$out"
mkdir -p "$out"
boundary_inputs "joint-timing: FAILED," joint-timing "$list" "$table" || exit 1

# The connections of the top module at its default configuration, which is
# the one every unit run synthesizes
boundary_query "joint-timing: FAILED," top "$top" "$out/top" "" || exit 1
if [ ! -f "$out/top/top.json" ]; then
  echo "joint-timing: FAILED, cannot read $top, see $out/top/yosys.log"
  exit 1
fi

python3 "$here/joint.py" prepare "$out/top/top.json" --table "$table" --build "$build" \
  --file-list "$list" --out "$out"
