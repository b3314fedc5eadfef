#!/usr/bin/env bash
# Run one test target or summarize a results folder
set -uo pipefail

mode=$1
results=$2
shift 2

known_file=${KNOWN_FAILURES:-dv/known_failures.rst}

# Print the tests that dv/known_failures.rst lists, one per line. A line that
# starts a test field but does not name one exactly stops the run, so a typo
# cannot quietly turn a known failure into an ordinary one.
known_tests() {
  if [ ! -f "$known_file" ]; then
    echo "run_tests: known-failure list $known_file is missing" >&2
    return 1
  fi
  local line status=0
  while IFS= read -r line; do
    case "$line" in
      :Test:* | Test:*)
        if [[ "$line" =~ ^:?Test:[[:space:]]+([A-Za-z0-9_]+)[[:space:]]*$ ]]; then
          echo "${BASH_REMATCH[1]}"
        else
          echo "run_tests: cannot parse '$line' in $known_file" >&2
          status=1
        fi
        ;;
    esac
  done <"$known_file"
  return $status
}

# Wall seconds since START and the CPU seconds (user and system) of every
# child this shell has waited for, as "wall=W cpu=C" in the variable spent.
# A test runs in a fresh shell, so the children are the test's own processes.
# times runs in this shell and not in a command substitution, whose subshell
# has no children of its own.
elapsed() {
  local now=$EPOCHREALTIME usage
  usage=$(mktemp)
  times >"$usage"
  spent=$(awk -v start="$1" -v now="$now" '
    function seconds(text,  parts) {
      split(text, parts, /[ms]/)
      return parts[1] * 60 + parts[2]
    }
    NR == 2 { cpu = seconds($1) + seconds($2) }
    END { printf "wall=%.1f cpu=%.1f\n", now - start, cpu }' "$usage")
  rm -f "$usage"
}

# The slowest tests by CPU time, and the sum over the run
slowest() {
  local results=$1 count=$2 name
  shift 2
  for name in "$@"; do
    sed -n 's/^time wall=\([0-9.]*\) cpu=\([0-9.]*\)$/\2 \1/p' "$results/$name.result" \
      2>/dev/null | awk -v name="$name" '{ print $1, $2, name }'
  done | sort -rn | awk -v count="$count" '
    { cpu += $1; wall += $2; tests++ }
    NR <= count { rows[NR] = sprintf("  %8.1f %8.1f  %s", $1, $2, $3) }
    END {
      if (tests == 0) exit
      print ""
      printf "Slowest tests, %d of %d\n", (tests < count ? tests : count), tests
      printf "  %8s %8s  %s\n", "CPU s", "wall s", "test"
      for (i = 1; i <= count && i <= tests; i++) print rows[i]
      printf "  %8.1f %8.1f  sum of %d tests\n", cpu, wall, tests
    }'
}

case "$mode" in
  one)
    name=$1
    limit=$2
    shift 2
    log="$results/$name.log"
    echo "running $name"
    start=$EPOCHREALTIME
    timeout --kill-after=10 "$limit" "$@" >"$log" 2>&1
    rc=$?
    elapsed "$start"
    echo "time $spent" >>"$log"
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
      printf 'PASS\ntime %s\n' "$spent" >"$results/$name.result"
    else
      printf 'FAIL %s\ntime %s\n' "$reason" "$spent" >"$results/$name.result"
      if known_tests 2>/dev/null | grep -qxF "$name"; then
        echo "KNOWN FAIL $name ($reason), log $log"
      else
        echo "FAIL $name ($reason), log $log"
      fi
      exit 1
    fi
    ;;
  summary)
    passed=0
    failed=0
    known=0
    listed=$(known_tests) || {
      echo "run_tests: the known-failure list cannot be read" >&2
      echo "0 passed, $# failed"
      exit 1
    }
    echo
    echo "Test summary"
    for name in "$@"; do
      if [ -f "$results/$name.result" ]; then
        line=$(head -n 1 "$results/$name.result")
      else
        line="FAIL did not run"
      fi
      is_known=0
      if grep -qxF "$name" <<<"$listed"; then
        is_known=1
      fi
      case "$line" in
        PASS)
          passed=$((passed + 1))
          if [ "$is_known" -eq 1 ]; then
            printf '  PASS  %s (listed as a known failure, passes now)\n' "$name"
          else
            printf '  PASS  %s\n' "$name"
          fi
          ;;
        *)
          if [ "$is_known" -eq 1 ]; then
            known=$((known + 1))
            printf '  KNOWN FAIL %s (%s)\n' "$name" "${line#FAIL }"
          else
            failed=$((failed + 1))
            printf '  FAIL  %s (%s)\n' "$name" "${line#FAIL }"
          fi
          ;;
      esac
    done

    # A listed test outside this run, or no longer in the suite, is named
    for name in $listed; do
      if ! printf '%s\n' "$@" | grep -qxF "$name"; then
        printf '  NOTE  %s is listed as a known failure but was not run\n' "$name"
      fi
    done

    slowest "$results" "${SLOWEST:-15}" "$@"
    echo
    echo "known failures: $known"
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
