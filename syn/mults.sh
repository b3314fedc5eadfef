#!/usr/bin/env bash
# Count the multipliers of one module: mults.sh OUTDIR TOP LIMIT FILE_LIST...
# A LIMIT of 0 counts without a limit.
set -uo pipefail
source "$(dirname "$0")/macro_libs.sh"

out=$1
top=$2
limit=$3
shift 3

export TMPDIR=/tmp
mkdir -p "$out"

if ! command -v yosys >/dev/null; then
  echo "mults: yosys not found on PATH"
  exit 1
fi
files=""
for list in "$@"; do
  if [ ! -f "$list" ]; then
    echo "mults: missing file list $list"
    exit 1
  fi
  files+=" $(grep -v '^\s*$' "$list" | tr '\n' ' ')"
done

# Macros are black boxes from their liberty views
libs=$(macro_libs mults) || exit 1
liberty=$(printf 'read_liberty -lib %s; ' $libs)

# Flatten and simplify, but stop before alumacc folds multipliers into $macc
yosys -l "$out/yosys.log" -q -p "
  ${liberty}
  read_slang -D SYNTHESIS --top $top $files
  hierarchy -check -top $top
  synth -top $top -flatten -noabc -run begin:coarse
  proc
  opt -full
  wreduce
  opt_clean
  tee -o $out/mul_cells.txt select -list t:\$mul
  tee -o $out/count.txt select -count t:\$mul
" >"$out/stdout.log" 2>&1
rc=$?

if [ "$rc" -ne 0 ]; then
  echo "mults: yosys FAILED, see $out/yosys.log"
  grep -iE 'error' "$out/yosys.log" | head -n 20
  exit 1
fi
count=$(sed -n 's/^\([0-9][0-9]*\) objects\.$/\1/p' "$out/count.txt" | tail -n 1)
if [ -z "$count" ]; then
  echo "mults: no count in $out/count.txt"
  exit 1
fi
if [ "$limit" -eq 0 ]; then
  echo "mults: $top has $count multipliers (no limit)"
else
  echo "mults: $top has $count multipliers (limit $limit)"
fi
if [ "$limit" -gt 0 ] && [ "$count" -gt "$limit" ]; then
  echo "mults: FAILED, above the limit"
  exit 1
fi
if [ "$count" -eq 0 ]; then
  echo "mults: FAILED, no multiplier found, the count is not trustworthy"
  exit 1
fi
