#!/usr/bin/env bash
# Cell area and pre-layout timing of one unit: area.sh TOP OUTDIR FILE_LIST
set -uo pipefail

top=$1
out=$2
list=$3
platform=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7
nldm=$platform/lib/NLDM

export TMPDIR=/tmp
mkdir -p "$out"

fail() {
  echo "area $top: FAILED, $1"
  exit 1
}

for tool in yosys sta; do
  command -v $tool >/dev/null || fail "$tool not found on PATH"
done
[ -f "$list" ] || fail "missing file list $list"

# Slow corner, RVT, as the flow's config.mk picks it
libs=()
for kind in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120; do
  [ -f "$nldm/asap7sc7p5t_$kind.lib.gz" ] || fail "missing $kind"
  zcat "$nldm/asap7sc7p5t_$kind.lib.gz" >"$out/$kind.lib"
  libs+=("$out/$kind.lib")
done
[ -f "$nldm/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" ] || fail "missing SEQ_RVT_SS"
libs+=("$nldm/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib")
cells=""
for lib in "${libs[@]}"; do
  cells+=" -liberty $lib"
done

liberty=""
macros=""
for lib in "$nldm"/fakeregfile_*.lib "$nldm"/fakeram7_*.lib; do
  liberty+="read_liberty -lib $lib; "
  macros+=" $lib"
done

files=$(grep -v '^\s*$' "$list" | tr '\n' ' ')

# Half-size and fractional-drive cells are left out, as in the flow
yosys -l "$out/yosys.log" -q -p "
  ${liberty}
  read_slang -D SYNTHESIS --keep-hierarchy --top $top $files
  hierarchy -check -top $top
  synth -top $top -noabc
  dfflibmap $cells
  abc -D 2712 $cells -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7*
  opt_clean -purge
  tee -o $out/stat.txt stat $cells $(for lib in $macros; do echo -n " -liberty $lib"; done)
  write_verilog -noattr $out/netlist.v
" >"$out/stdout.log" 2>&1 || fail "yosys, see $out/yosys.log"
grep -q 'Chip area for' "$out/stat.txt" || fail "no chip area in $out/stat.txt"

# Data pins only, because resets are not buffered before placement
cat >"$out/timing.tcl" <<EOF
$(for lib in "${libs[@]}"; do echo "read_liberty $lib"; done)
$(for lib in $macros; do echo "read_liberty $lib"; done)
read_verilog $out/netlist.v
link_design $top
read_sdc $(dirname "$0")/constraint.sdc
set_false_path -to [get_pins -hierarchical */RESETN]
set_false_path -to [get_pins -hierarchical */SETN]

# Worst slack and failing endpoints of every instance two levels down
set units {}
foreach path_end [find_timing_paths -path_delay max -group_path_count 10000000 \
  -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack] {
  set levels [lrange [split [get_full_name [\$path_end pin]] /] 0 end-2]
  set unit [join [lrange \$levels 0 1] /]
  if { \$unit eq "" } { set unit "(top)" }
  set slack [\$path_end slack]
  if { ![dict exists \$units \$unit] } { dict set units \$unit [list \$slack 0 0] }
  lassign [dict get \$units \$unit] worst failing endpoints
  if { \$slack < 0 } { incr failing }
  dict set units \$unit [list \$worst \$failing [expr { \$endpoints + 1 }]]
}
puts [format "%-40s %10s %8s %10s" unit worst_ps failing endpoints]
foreach unit [lsort [dict keys \$units]] {
  lassign [dict get \$units \$unit] worst failing endpoints
  puts [format "%-40s %10s %8d %10d" \$unit [sta::format_time \$worst 1] \$failing \$endpoints]
}
set failing_total 0
set endpoint_total 0
foreach unit [dict keys \$units] {
  lassign [dict get \$units \$unit] worst failing endpoints
  incr failing_total \$failing
  incr endpoint_total \$endpoints
}
puts "failing endpoints \$failing_total of \$endpoint_total"
puts ""

report_checks -path_delay max -group_path_count 500 -endpoint_path_count 1 -digits 1 -fields {slew cap} -format end
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 -digits 1 -fields {fanout cap slew}
report_worst_slack -max -digits 1
exit
EOF
sta -no_splash "$out/timing.tcl" >"$out/timing.txt" 2>&1 || fail "sta, see $out/timing.txt"
grep -q '^worst slack' "$out/timing.txt" || fail "no worst slack in $out/timing.txt"
grep -q '^failing endpoints' "$out/timing.txt" || fail "no endpoint count in $out/timing.txt"

echo "area $top: $(grep 'Chip area for' "$out/stat.txt" | tail -n 1 | sed 's/.*: //') um^2," \
  "$(grep '^worst slack' "$out/timing.txt" | sed 's/worst slack/worst setup slack/') ps," \
  "$(grep '^failing endpoints' "$out/timing.txt")"
