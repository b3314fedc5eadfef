#!/usr/bin/env bash
# Verilator, then the precompiled headers, objects and archives of its
# output folder are deleted once the binary is linked.
#
# CI runs every build through this, because each test build leaves about
# 220 MB of precompiled headers and a full run would need some 14 GB of disk.
# A later rebuild compiles again, mostly from the compiler cache.
set -uo pipefail

verilator "$@"
status=$?
[ "$status" -eq 0 ] || exit "$status"

output=""
previous=""
for argument in "$@"; do
  [ "$previous" = "-Mdir" ] && output=$argument
  previous=$argument
done

if [ -n "$output" ] && [ -d "$output" ]; then
  find "$output" -maxdepth 1 -type f \( -name '*.gch' -o -name '*.o' -o -name '*.a' \) -delete
fi
exit 0
