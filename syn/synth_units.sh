#!/usr/bin/env bash
# Flow synthesis of several units back to back: synth_units.sh UNIT...
set -uo pipefail

build=${BUILD:-build}
limit=${UNIT_TIMEOUT:-3600}
log_dir="$build/synth-units"
summary="$log_dir/summary.txt"
mkdir -p "$log_dir"
status=0

for unit in "$@"; do
  commit=$(git rev-parse --short HEAD)
  git diff --quiet HEAD -- rtl || commit="$commit+changes"
  work="$build/orfs/$unit"
  log="$log_dir/$unit.log"
  rm -rf "$work"

  # The time limit stops the whole process group, so Yosys and OpenROAD end too
  start=$(date +%s)
  timeout "$limit" make --no-print-directory synth SYNTH_TOP="$unit" BUILD="$build" >"$log" 2>&1
  result=$?
  minutes=$(( ($(date +%s) - start + 59) / 60 ))

  stat="$work/reports/asap7/darter_$unit/base/synth_stat.txt"
  timing="$work/reports/asap7/darter_$unit/base/synth_timing.txt"
  cells=$(sed -n '/=== design hierarchy ===/,$p' "$stat" 2>/dev/null | grep -m1 -iE 'Number of cells|cells$' | grep -oE '[0-9]+' | head -n 1)
  area=$(sed -n '/=== design hierarchy ===/,$p' "$stat" 2>/dev/null | grep -m1 -i 'Chip area' | grep -oE '[0-9.]+$')
  if [ -z "$area" ]; then
    cells=$(grep -m1 -iE 'Number of cells|cells$' "$stat" 2>/dev/null | grep -oE '[0-9]+' | head -n 1)
    area=$(grep -m1 -i 'Chip area' "$stat" 2>/dev/null | grep -oE '[0-9.]+$')
  fi
  slack=$(grep -m1 -E '^ *-?[0-9.]+ +slack' "$timing" 2>/dev/null | awk '{ print $1 }')
  failing=$(sed -n 's/^failing \([0-9][0-9]*\)$/\1/p' "$timing" 2>/dev/null)
  endpoints=$(sed -n 's/^endpoints \([0-9][0-9]*\)$/\1/p' "$timing" 2>/dev/null)
  arrival=$(sed -n 's/^output_arrival \([^ ]*\).*$/\1/p' "$timing" 2>/dev/null)

  if [ "$result" -eq 124 ]; then
    verdict="STOPPED after $limit s in $(ls -t "$work"/logs/asap7/darter_"$unit"/base 2>/dev/null | head -n 1)"
    status=1
  elif [ "$result" -ne 0 ] || [ -z "$cells" ] || [ -z "$area" ] || [ -z "$slack" ] || [ -z "$failing" ]; then
    verdict="FAILED (exit $result), see $log"
    status=1
  else
    verdict="ok"
  fi
  printf '%-18s cells %-8s area_um2 %-10s wns_ps %-8s failing %-6s endpoints %-8s out_ps %-7s minutes %-4s commit %s %s\n' \
    "$unit" "${cells:--}" "${area:--}" "${slack:--}" "${failing:--}" "${endpoints:--}" "${arrival:--}" "$minutes" "$commit" "$verdict" |
    tee -a "$summary"
done

exit $status
