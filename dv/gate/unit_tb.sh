#!/usr/bin/env bash
# Runs a unit testbench in Verilator with one unit replaced by its synthesized netlist.
# Usage: dv/gate/unit_tb.sh <testbench> <unit> <netlist> <folder>
set -eu
bench=$1
unit=$2
netlist=$3
folder=$4
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell

test -s "$netlist" || { echo "$bench: no netlist at $netlist"; exit 1; }
mkdir -p "$folder"

# The unit's RTL and its bound checker leave the list, because the checker reads internal signals
grep -v -e "^rtl/$unit.sv\$" -e "^rtl/${unit}_chk.sv\$" "dv/unit/$bench/$bench.f" > "$folder/$bench.f"
{
  echo "$netlist"
  ls "$cells"/*RVT*.v "$cells/empty.v"
} >> "$folder/$bench.f"

JOBS=${JOBS:-2} dv/build_tb.sh "$folder/obj" -f "$folder/$bench.f" --top-module "tb_wf_$bench" \
  > "$folder/build.log" 2>&1 || { tail -30 "$folder/build.log"; exit 1; }
"$folder/obj/tb" > "$folder/run.log" 2>&1 || true
grep "^$bench: [0-9]* passed" "$folder/run.log" || { tail -20 "$folder/run.log"; exit 1; }
grep -q "^$bench: [0-9]* passed, 0 failed" "$folder/run.log"
