#!/usr/bin/env bash
# Run one test target or summarize a results folder
set -uo pipefail

mode=$1
results=$2
shift 2

case "$mode" in
  one)
    name=$1
    limit=$2
    shift 2
    log="$results/$name.log"
    echo "running $name"
    timeout --kill-after=10 "$limit" "$@" >"$log" 2>&1
    rc=$?
    verdict=$(grep -E '^[[:space:]]*(PASS|FAIL)[[:space:]]*$' "$log" | tail -n 1 | tr -d '[:space:]')
    if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
      reason="timeout after ${limit} s"
    elif [ "$rc" -ne 0 ]; then
      reason="exit code $rc"
    elif [ "$verdict" != "PASS" ]; then
      reason="no final PASS line"
    elif grep -q '^%Error' "$log"; then
      reason="%Error in log"
    else
      reason=""
    fi
    if [ -z "$reason" ]; then
      echo "PASS" >"$results/$name.result"
    else
      echo "FAIL $reason" >"$results/$name.result"
      echo "FAIL $name ($reason), log $log"
      exit 1
    fi
    ;;
  summary)
    passed=0
    failed=0
    echo
    echo "Test summary"
    for name in "$@"; do
      if [ -f "$results/$name.result" ]; then
        line=$(head -n 1 "$results/$name.result")
      else
        line="FAIL did not run"
      fi
      case "$line" in
        PASS)
          passed=$((passed + 1))
          printf '  PASS  %s\n' "$name"
          ;;
        *)
          failed=$((failed + 1))
          printf '  FAIL  %s (%s)\n' "$name" "${line#FAIL }"
          ;;
      esac
    done
    echo "$passed passed, $failed failed"
    if [ "$failed" -ne 0 ] || [ "$passed" -eq 0 ]; then
      exit 1
    fi
    ;;
  *)
    echo "usage: run_tests.sh one RESULTS NAME TIMEOUT COMMAND... | summary RESULTS NAMES..." >&2
    exit 2
    ;;
esac
