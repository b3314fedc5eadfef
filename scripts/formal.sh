#!/usr/bin/env bash
# Run every SymbiYosys proof: formal.sh OUTDIR
set -uo pipefail

mkdir -p "$1"
out=$(cd "$1" && pwd)
export TMPDIR=/tmp

if ! command -v sby >/dev/null; then
  echo "formal: sby not found on PATH"
  exit 1
fi

# file and task of each proof
jobs=(
  "formal/cfr/cfr_peak.sby peak"
  "formal/cfr/cfr_bank.sby bank"
  "formal/dpd/dr_dpd.sby bank"
  "formal/dpd/dr_dpd.sby act"
  "formal/loop/dr_loop.sby bank"
  "formal/duc/duc_nco.sby phase"
  "formal/cfr/cfr_clip.sby rsqrt"
  "formal/cfr/cfr_clip.sby steps"
  "formal/cfr/cfr_clip.sby small6"
)

status=0
for job in "${jobs[@]}"; do
  read -r file task <<<"$job"
  name=$(basename "$file" .sby)_$task
  if [ ! -f "$file" ]; then
    echo "formal $name: missing $file"
    status=1
    continue
  fi
  # file paths inside a .sby are relative to its own folder
  (cd "$(dirname "$file")" && sby -f -d "$out/$name" "$(basename "$file")" "$task") \
    >"$out/$name.log" 2>&1
  rc=$?
  verdict=$(cat "$out/$name/status" 2>/dev/null)
  if [ "$rc" -eq 0 ] && [[ "$verdict" == PASS* ]]; then
    echo "formal $name: $verdict"
  else
    echo "formal $name: FAILED (exit $rc, status '${verdict:-none}'), log $out/$name.log"
    status=1
  fi
done
exit $status
