#!/usr/bin/env bash
# Lint one build with Verilator -Wall and slang: lint.sh NAME TOP OUTDIR FILE_LIST...
set -uo pipefail

name=$1
top=$2
out=$3
shift 3

mkdir -p "$out"
file_args=()
for list in "$@"; do
  if [ ! -f "$list" ]; then
    echo "lint $name: missing file list $list"
    exit 1
  fi
  file_args+=(-f "$list")
done

for tool in verilator slang; do
  if ! command -v "$tool" >/dev/null; then
    echo "lint $name: $tool not found on PATH"
    exit 1
  fi
done

status=0

verilator --lint-only -Wall rtl/lint_waivers.vlt "${file_args[@]}" --top-module "$top" \
  >"$out/verilator.log" 2>&1
rc=$?
warnings=$(grep -c '^%\(Warning\|Error\)' "$out/verilator.log")
if [ "$rc" -ne 0 ] || [ "$warnings" -ne 0 ]; then
  echo "lint $name: verilator -Wall on $top FAILED ($warnings messages, exit $rc)"
  grep '^%' "$out/verilator.log" | head -n 40
  status=1
else
  echo "lint $name: verilator -Wall on $top clean"
fi

slang --top "$top" "${file_args[@]}" >"$out/slang.log" 2>&1
rc=$?
if [ "$rc" -ne 0 ] || ! grep -q 'Build succeeded: 0 errors, 0 warnings' "$out/slang.log"; then
  echo "lint $name: slang on $top FAILED (exit $rc)"
  grep -E 'error|warning' "$out/slang.log" | head -n 40
  status=1
else
  echo "lint $name: slang on $top clean"
fi

exit $status
