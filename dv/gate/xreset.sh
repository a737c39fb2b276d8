#!/usr/bin/env bash
# Runs a unit's reset-from-X testbench in Icarus on its synthesized netlist and the ASAP7 cell models.
# Usage: dv/gate/xreset.sh <unit> <netlist> <folder>
set -eu
unit=$1
netlist=$2
folder=$3
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
name=${unit#wf_}

test -s "$netlist" || { echo "gate_$name: no netlist at $netlist"; exit 1; }
mkdir -p "$folder"

# The netlist instantiates only library cells, so the package is read for the testbench's types alone
iverilog -g2012 -o "$folder/gate_$name.vvp" -s "tb_gate_$name" \
  rtl/wf_cfg_pkg.sv rtl/wf_pkg.sv "$netlist" "$cells"/*RVT*.v "$cells/empty.v" "dv/gate/tb_gate_$name.sv" \
  > "$folder/gate_$name.build.log" 2>&1 || { tail -20 "$folder/gate_$name.build.log"; exit 1; }
vvp -n "$folder/gate_$name.vvp" > "$folder/gate_$name.log" 2>&1 || true
grep "^gate_$name:" "$folder/gate_$name.log" || { tail -20 "$folder/gate_$name.log"; exit 1; }
grep -q "^gate_$name: [0-9]* checks passed" "$folder/gate_$name.log"
