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
  "formal/dpd/dr_dpd.sby pair"
  "formal/loop/dr_loop.sby bank"
  "formal/duc/duc_nco.sby phase"
  "formal/cfr/cfr_clip.sby rsqrt"
  "formal/cfr/cfr_clip.sby steps"
  "formal/cfr/cfr_clip.sby small6"
)

# One proof per job slot, because each engine is single-threaded. The
# verdicts are printed in the order of the list once every proof has ended.
prove() {
  local file=$1 task=$2 name=$3 rc verdict
  # file paths inside a .sby are relative to its own folder
  (cd "$(dirname "$file")" && sby -f -d "$out/$name" "$(basename "$file")" "$task") \
    >"$out/$name.log" 2>&1
  rc=$?
  verdict=$(cat "$out/$name/status" 2>/dev/null)
  if [ "$rc" -eq 0 ] && [[ "$verdict" == PASS* ]]; then
    echo "formal $name: $verdict" >"$out/$name.verdict"
  else
    echo "formal $name: FAILED (exit $rc, status '${verdict:-none}'), log $out/$name.log" \
      >"$out/$name.verdict"
  fi
}

slots=${JOBS:-1}
names=()
status=0
for job in "${jobs[@]}"; do
  read -r file task <<<"$job"
  name=$(basename "$file" .sby)_$task
  names+=("$name")
  rm -f "$out/$name.verdict"
  if [ ! -f "$file" ]; then
    echo "formal $name: missing $file" >"$out/$name.verdict"
    continue
  fi
  while [ "$(jobs -rp | wc -l)" -ge "$slots" ]; do
    wait -n
  done
  prove "$file" "$task" "$name" &
done
wait

for name in "${names[@]}"; do
  if [ -f "$out/$name.verdict" ]; then
    cat "$out/$name.verdict"
  else
    echo "formal $name: FAILED (no verdict)"
  fi
  grep -q "^formal $name: PASS" "$out/$name.verdict" 2>/dev/null || status=1
done
exit $status
