#!/usr/bin/env bash
# Gate-level run of dr_txout against its RTL: run.sh OUTDIR NETLIST
set -uo pipefail

out=$1
netlist=$2
cells=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell
bench=dv/gls/dr_txout_gls_tb.sv
mkdir -p "$out"

fail() {
  echo "gls: FAILED, $1"
  exit 1
}

for tool in verilator iverilog vvp; do
  command -v "$tool" >/dev/null || fail "$tool not found on PATH"
done
[ -f "$netlist" ] || fail "no netlist $netlist"

# Expected outputs from the RTL, random initial values
expected="$out/expected.hex"
verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -x-assign unique -x-initial unique \
  -j 2 -CFLAGS -O1 --top-module dr_txout_gls_tb --Mdir "$out/rtl" \
  -f rtl/common/common.f -f rtl/txout/dr_txout.f "$bench" >"$out/rtl_build.log" 2>&1 ||
  fail "RTL build, see $out/rtl_build.log"
"$out/rtl/Vdr_txout_gls_tb" +verilator+rand+reset+2 +verilator+seed+1 +expected="$expected" \
  >"$out/rtl.log" 2>&1
[ "$(grep -E '^(PASS|FAIL)' "$out/rtl.log" | tail -n 1)" = PASS ] || fail "RTL run, see $out/rtl.log"

# Netlist from X, with the cell models of the PDK and no timing
models=$(ls "$cells"/asap7sc7p5t_*.v)
iverilog -g2012 -DGLS -s dr_txout_gls_tb -o "$out/gls.vvp" "$bench" "$netlist" $models \
  >"$out/gls_build.log" 2>&1 || fail "netlist build, see $out/gls_build.log"
vvp -n "$out/gls.vvp" +expected="$expected" >"$out/gls.log" 2>&1
grep -vE '^(PASS|FAIL)$' "$out/gls.log" | tail -n 5
[ "$(grep -E '^(PASS|FAIL)' "$out/gls.log" | tail -n 1)" = PASS ] || fail "netlist run, see $out/gls.log"
echo "gls: $netlist matches the RTL on every output after reset, none unknown"
