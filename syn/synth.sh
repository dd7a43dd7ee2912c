#!/bin/bash
# Synthesize one configuration with the OpenROAD flow (Yosys via read_slang) on ASAP7 and time the
# netlist at the slow and fast corners; fails on a missed sign-off gate. usage: synth.sh <config> <out dir>
set -euo pipefail
cfg=$1; out=$(realpath -m "$2"); root=$(pwd)
source "$root/syn/flow_env.sh"
flow_env "$cfg" km_top "$out"
start=$(date +%s)
flow synth > "$out/flow.log" 2>&1 || { tail -n 30 "$out/flow.log"; echo "synth: flow failed"; exit 1; }
odb="$FLOW_RESULTS/1_synth.odb"
[ -f "$odb" ] || { echo "synth: no $odb"; exit 1; }
echo "synthesis $(( $(date +%s) - start )) s" > "$out/time.txt"
cp "$FLOW_REPORTS/synth_stat.txt" "$out/synth_stat.txt"
flow_sta "$odb" "" "$out"
