#!/bin/bash
# Place and route one unit of the bench configuration with the OpenROAD flow on ASAP7 and time the
# routed layout at the slow and fast corners; fails on a missed sign-off gate. usage: pnr.sh <module> <out dir>
set -euo pipefail
unit=$1; out=$(realpath -m "$2"); root=$(pwd)
source "$root/syn/flow_env.sh"
flow_env bench "$unit" "$out"
start=$(date +%s)
# up to the final report; the merged GDS is not needed (the macros have none)
flow "$FLOW_LOGS/6_report.log" > "$out/flow.log" 2>&1 ||
  { tail -n 30 "$out/flow.log"; echo "pnr $unit: flow failed"; exit 1; }
echo "place and route $(( $(date +%s) - start )) s" > "$out/time.txt"
# the detailed router's last count; none found fails in the timing step
export KM_DRC
KM_DRC=$(grep -o "Number of violations = [0-9]*" "$FLOW_LOGS/5_2_route.log" | tail -n 1 |
  grep -o "[0-9]*$" || true)
flow_sta "$FLOW_RESULTS/6_final.odb" "$FLOW_RESULTS/6_final.spef" "$out"
