#!/usr/bin/env bash
# Unit-boundary check of the product:
# boundary.sh TOP OUTDIR FILE_LIST TABLE [OPENED_UNIT...]
set -uo pipefail

top=$1
out=$2
list=$3
table=$4
shift 4
opened=("$@")
here=$(dirname "$0")
source "$here/boundary_read.sh"

export TMPDIR=/tmp
mkdir -p "$out"
boundary_inputs boundary: boundary "$list" "$table" || exit 1

# Two paths show every connection pattern between the units of the top.
# The opened units are read at their defaults, as their own flow runs are.
boundary_query boundary: top "$top" "$out/top/$top" \
  "-G CFG='{paths:2,carriers:4,generators:6,pulse_taps:255,branches:8,lut_bins:128,coeffs:32,capture_depth:8192,memory_depth:16,rx_chains:1}" ||
  exit 1
levels=("$out/top/$top/top.json")
for unit in "${opened[@]}"; do
  boundary_query boundary: top "$unit" "$out/top/$unit" "" || exit 1
  levels+=("$out/top/$unit/top.json")
done
units=$(python3 "$here/boundary.py" units "${levels[@]}") || exit 1

# Two unit reads at a time, the largest first
status=0
running=0
for unit in dr_rx_path dr_ddc dr_path $(echo "$units" | tr ' ' '\n' |
  grep -vxE 'dr_rx_path|dr_ddc|dr_path'); do
  case " $units " in
    *" $unit "*) ;;
    *) continue ;;
  esac
  boundary_query boundary: unit "$unit" "$out/$unit" "" &
  running=$((running + 1))
  if [ "$running" -ge 2 ]; then
    wait -n || status=1
    running=$((running - 1))
  fi
done
while [ "$running" -gt 0 ]; do
  wait -n || status=1
  running=$((running - 1))
done

python3 "$here/boundary.py" check "${levels[@]}" --table "$table" --results "$out" ||
  status=1
exit $status
