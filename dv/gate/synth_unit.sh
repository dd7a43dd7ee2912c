#!/bin/bash
# Synthesis only (no timing) of one bench unit with the stock flow, to the flow's Verilog netlist,
# for gate-level runs on a small design. usage: synth_unit.sh <module> <out dir>
set -euo pipefail
unit=$1; out=$(realpath -m "$2"); root=$(pwd)
source "$root/syn/flow_env.sh"
flow_env bench "$unit" "$out"
flow "$FLOW_RESULTS/1_2_yosys.v" > "$out/flow.log" 2>&1 ||
  { tail -n 30 "$out/flow.log"; echo "synth_unit $unit: flow failed"; exit 1; }
cp "$FLOW_RESULTS/1_2_yosys.v" "$out/netlist.v"
echo "netlist: $out/netlist.v"
