#!/usr/bin/env bash
# Elaborate one build flattened in Yosys and fail on latches, loops and bad
# drivers: elab.sh TOP OUTDIR FILE_LIST [BLACK_BOX_MODULE...]
set -uo pipefail

top=$1
out=$2
list=$3
shift 3
# A module with type parameters cannot be a slang black box, so the hierarchy
# is kept and Yosys empties the named modules instead
read_options=""
boxes=""
scope="across the flattened hierarchy"
for module in "$@"; do
  read_options="--keep-hierarchy"
  boxes+="blackbox ${module}*; "
  scope+=", $module as a black box"
done
source "$(dirname "$0")/macro_libs.sh"

export TMPDIR=/tmp
mkdir -p "$out"

if ! command -v yosys >/dev/null; then
  echo "elab $top: yosys not found on PATH"
  exit 1
fi
if [ ! -f "$list" ]; then
  echo "elab $top: missing file list $list"
  exit 1
fi

# check runs after opt -fast, because on the raw proc output its time grows
# far past the CI budget for the wide multiplexers of the carrier contexts.

# Macros are black boxes from their liberty views
libs=$(macro_libs "elab $top") || exit 1
liberty=$(printf 'read_liberty -lib %s; ' $libs)

files=$(grep -v '^\s*$' "$list" | tr '\n' ' ')

yosys -l "$out/yosys.log" -q -p "
  ${liberty}
  read_slang -D SYNTHESIS $read_options --top $top $files
  hierarchy -check -top $top
  ${boxes}
  hierarchy -top $top
  proc
  flatten
  opt_clean
  tee -o $out/latches.txt select -count t:\$dlatch t:\$adlatch t:\$dlatchsr
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
  opt -fast
  check -assert
" >"$out/stdout.log" 2>&1
rc=$?

if [ "$rc" -ne 0 ]; then
  echo "elab $top: FAILED, see $out/yosys.log"
  grep -iE 'error|warning|latch|loop|driver' "$out/yosys.log" | head -n 40
  exit 1
fi
if ! grep -q 'Found and reported 0 problems' "$out/yosys.log"; then
  echo "elab $top: FAILED, no check summary in $out/yosys.log"
  exit 1
fi
echo "elab $top: no latch, combinational loop, undriven or multiply driven net $scope"
