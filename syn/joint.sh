#!/usr/bin/env bash
# Top netlist for make joint-timing: joint.sh TOP OUTDIR FILE_LIST TABLE BUILD
set -uo pipefail

top=$1
out=$2
list=$3
table=$4
build=$5
here=$(dirname "$0")
source "$here/macro_libs.sh"

export TMPDIR=/tmp
rm -rf "$out"
mkdir -p "$out/top"

for tool in yosys python3; do
  if ! command -v "$tool" >/dev/null; then
    echo "joint-timing: FAILED, $tool not found on PATH"
    exit 1
  fi
done
for file in "$list" "$table"; do
  if [ ! -f "$file" ]; then
    echo "joint-timing: FAILED, missing $file"
    exit 1
  fi
done

# The connections of the top module at its default configuration, which is
# the one every unit run synthesizes
libs=$(macro_libs joint-timing) || exit 1
export BOUNDARY_LIBS=$(echo $libs)
export BOUNDARY_FILES=$(grep -v '^\s*$' "$list" | tr '\n' ' ')
BOUNDARY_MODE=top BOUNDARY_UNIT=$top BOUNDARY_OUT=$out/top BOUNDARY_OPTIONS="" \
  yosys -q -l "$out/top/yosys.log" -c "$here/boundary.tcl" >"$out/top/stdout.log" 2>&1
if [ $? -ne 0 ] || [ ! -f "$out/top/top.json" ]; then
  echo "joint-timing: FAILED, cannot read $top, see $out/top/yosys.log"
  exit 1
fi

python3 "$here/joint.py" prepare "$out/top/top.json" --table "$table" --build "$build" \
  --file-list "$list" --out "$out"
