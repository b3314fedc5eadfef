#!/usr/bin/env bash
# Check the reports of a flow run: check_flow.sh synth|pnr WORK_HOME TOP
set -uo pipefail

stage=$1
work=$2
top=$3
results="$work/results/asap7/darter_$top/base"
reports="$work/reports/asap7/darter_$top/base"

fail() {
  echo "$stage $top: FAILED, $1"
  exit 1
}

case "$stage" in
  synth)
    [ -f "$results/1_synth.v" ] || [ -f "$results/1_2_yosys.v" ] || fail "no synthesized netlist in $results"
    stat=$(ls "$reports"/synth_stat.txt 2>/dev/null | head -n 1)
    [ -n "$stat" ] || fail "no synth_stat.txt in $reports"
    # A hierarchical run lists every kept module first, then the totals
    summary=$(sed -n '/=== design hierarchy ===/,$p' "$stat")
    [ -n "$summary" ] || summary=$(cat "$stat")
    cells=$(echo "$summary" | grep -m1 -iE 'Number of cells|cells$')
    [ -n "$cells" ] || fail "no cell count in $stat"
    area=$(echo "$summary" | grep -m1 -i 'Chip area')
    [ -n "$area" ] || fail "no chip area in $stat"
    timing="$reports/synth_timing.txt"
    [ -f "$timing" ] || fail "no $timing"
    endpoints=$(sed -n 's/^endpoints \([0-9][0-9]*\)$/\1/p' "$timing")
    [ -n "$endpoints" ] && [ "$endpoints" -gt 0 ] || fail "no timed endpoint in $timing"
    slack=$(grep -m1 -E '^ *-?[0-9.]+ +slack' "$timing" | awk '{ print $1 }')
    [ -n "$slack" ] || fail "no worst path in $timing"
    arrival=$(sed -n 's/^output_arrival \(.*\)$/\1/p' "$timing")
    [ -n "$arrival" ] || fail "no output arrival in $timing"
    table=$(sed -n '/^unit /,/^$/p' "$timing" | sed '/^$/d')
    [ "$(echo "$table" | wc -l)" -gt 1 ] || fail "no unit table in $timing"
    echo "$stage $top: netlist written, $cells, $area"
    echo "$stage $top: worst setup slack $slack ps over $endpoints endpoints, data pins only"
    echo "$stage $top: latest output arrival $arrival"
    echo "$table"
    echo "$stage $top: per unit, gates counted with the registers they feed, see $timing"
    ;;
  pnr)
    summary="$reports/pnr_summary.txt"
    drc="$reports/5_route_drc.rpt"
    [ -f "$reports/6_finish.rpt" ] || fail "no 6_finish.rpt in $reports"
    [ -f "$summary" ] || fail "no $summary"
    [ -f "$drc" ] || fail "no $drc"
    for key in core_area_um2 utilization_percent "WC setup" "WC hold" "BC setup" "BC hold" \
      "WC recovery" "WC removal" "BC recovery" "BC removal" "WC power_mw" "BC power_mw"; do
      grep -q "^$key " "$summary" || fail "no $key line in $summary"
    done
    # 1 / 368.64 MHz is 2,712.67 ps, and the constraint must not be slower
    period=$(awk '$1 == "clock_period_ps" { print $2 }' "$summary")
    [ -n "$period" ] || fail "no clock period in $summary"
    awk -v period="$period" 'BEGIN { exit !(period > 0 && period <= 2712.67) }' ||
      fail "clock period $period ps is slower than 368.64 MHz"
    macros=$(awk '$1 == "macros" && $3 == "placed" { print $2 - $4 }' "$summary")
    [ -n "$macros" ] || fail "no macro line in $summary"
    violations=$(grep -c 'violation type' "$drc")
    cat "$summary"
    [ "$macros" -eq 0 ] || fail "$macros macros not placed inside the core"
    echo "route_drc_violations $violations"
    [ "$violations" -eq 0 ] || fail "$violations router DRC violations"
    # The reset release must be timed: a unit with no recovery or removal
    # endpoint has lost its reset constraint
    untimed=$(awk '($2 == "recovery" || $2 == "removal") && $3 == "endpoints" { print $1, $2 }' "$summary")
    [ -z "$untimed" ] || fail "reset release not timed: $(echo $untimed)"
    negative=$(awk '/ wns_ps / && ($4 + 0 < 0 || $6 + 0 < 0) { print $1, $2 }' "$summary")
    [ -z "$negative" ] || fail "negative slack: $(echo $negative)"
    echo "$stage $top: routed with no DRC violation and no negative setup, hold, recovery or removal slack"
    ;;
  *)
    fail "unknown stage"
    ;;
esac
