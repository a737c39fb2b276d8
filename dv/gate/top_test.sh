#!/usr/bin/env bash
# Runs top-level SF tests in Verilator with one unit of the slice replaced by its synthesized netlist.
# Usage: dv/gate/top_test.sh <unit> <netlist> <folder> <test>...
set -eu
unit=$1
netlist=$2
folder=$3
shift 3
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell

test -s "$netlist" || { echo "top: no netlist at $netlist"; exit 1; }
mkdir -p "$folder"

# The unit's RTL and its bound checker leave the lists, because the checker reads internal signals
grep -v -e "^rtl/$unit.sv\$" rtl/wf_sf.f > "$folder/design.f"
{
  echo "$netlist"
  ls "$cells"/*RVT*.v "$cells/empty.v"
} >> "$folder/design.f"
grep -v -e "^rtl/${unit}_chk.sv\$" rtl/wf_chk.f > "$folder/chk.f"

# The model is built without optimization, because gcc takes hours on the gate-level slice and
# only a few tests run on it
MAKEFLAGS="OPT_FAST=-O0 OPT_GLOBAL=-O0" JOBS=${JOBS:-2} dv/build_tb.sh "$folder/obj" -GVARIANT=0 -f "$folder/design.f" -f "$folder/chk.f" \
  -f dv/tb/tb.f --top-module tb_top > "$folder/build.log" 2>&1 || { tail -30 "$folder/build.log"; exit 1; }

failed=0
for test in "$@"; do
  args=$(awk -v name="$test" '$1 == name && $2 == "sf" { $1 = ""; $2 = ""; print }' dv/tests/tests.list)
  test -n "$args" || { echo "FAIL  $test (not an SF test of the list)"; failed=1; continue; }
  # shellcheck disable=SC2086
  timeout 1800 "$folder/obj/tb" $args +verilator+rand+reset+2 > "$folder/$test.log" 2>&1 || true
  result=$(grep -m1 '^RESULT ' "$folder/$test.log" || true)
  if [[ "$result" == "RESULT $test PASS"* ]]; then
    echo "PASS  $test"
  else
    echo "FAIL  $test (${result:-no result line})"
    failed=1
  fi
done
exit $failed
