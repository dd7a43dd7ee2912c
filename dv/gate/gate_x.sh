#!/bin/bash
# The bench netlist from X in Icarus (no DPI): dv/gate/km_gate_x.sv. With GATE_UNIT=<module>,
# that unit's own netlist (dv/gate/synth_unit.sh) under km_gate_x_<name>.sv.
# GATE_X_NO_RESET=1: reset never asserted, a run that must fail. Writes build/gate_x[_<unit>].
set -u
unit=${GATE_UNIT:-}
out=build/gate_x${unit:+_$unit}
defs=()
[ "${GATE_X_NO_RESET:-0}" = 1 ] && { out=${out}_no_reset; defs=(-DKM_GATE_X_NO_RESET); }
mkdir -p "$out"
rm -f "$out/result"
fail() { echo "FAIL $1" > "$out/result"; echo "gate_x: $1"; exit 1; }
source dv/gate/netlist.sh || fail "FLOW_HOME not set"
if [ -n "$unit" ]; then
  netlist=build/gate_unit_$unit/netlist.v
  [ -f "$netlist" ] || dv/gate/synth_unit.sh "$unit" "build/gate_unit_$unit" ||
    fail "unit synthesis"
  top=km_gate_x_${unit#km_}; harness=dv/gate/$top.sv
else
  netlist=$(gate_netlist "$out" 2> "$out/netlist.err") || fail "$(cat "$out/netlist.err")"
  top=km_gate_x; harness=dv/gate/km_gate_x.sv
fi
echo "netlist: $netlist ($(grep -c '_ASAP7_75t_R ' "$netlist") cells)" | tee "$out/netlist.txt"
models=$(python3 dv/gate/icarus_models.py dv/macro/files.f "$out/macro") || fail "macro models"
# the macro checks first: every expected error raised, and none on a known access
# shellcheck disable=SC2086  # word list
iverilog -g2012 -o "$out/models.vvp" -s km_gate_x_models dv/gate/km_gate_x_models.sv $models \
  > "$out/models.log" 2>&1 && vvp -n "$out/models.vvp" >> "$out/models.log" 2>&1 &&
  grep -q "gate_x models: done" "$out/models.log" || fail "macro check run"
diff <(sed -n 's/^expect: //p' "$out/models.log" | sort) \
  <(sed -n 's/^ERROR: [^ ]*: //p' "$out/models.log" | sort) > "$out/models.diff" ||
  { cat "$out/models.diff"; fail "macro checks: raised and expected errors differ"; }
# shellcheck disable=SC2086  # word lists
/usr/bin/time -f "compile %e s, %M kB" -o "$out/time.compile" \
  iverilog -g2012 "${defs[@]}" -o "$out/sim.vvp" -s "$top" "$harness" "$netlist" $models \
  $GATE_CELLS > "$out/compile.log" 2>&1 || { tail -n 20 "$out/compile.log"; fail "compile"; }
/usr/bin/time -f "run %e s, %M kB" -o "$out/time.run" \
  timeout "${GATE_TIMEOUT:-7200}" vvp -n "$out/sim.vvp" > "$out/run.log" 2>&1
rc=$?
cat "$out/time.compile" "$out/time.run" | tee "$out/time"
grep -E "^X:|^gate_x:|GATE X|ERROR" "$out/run.log" | head -n 40
if [ $rc -eq 0 ] && grep -q "GATE X PASS" "$out/run.log" && ! grep -q "ERROR" "$out/run.log"; then
  echo PASS > "$out/result"
else
  echo "FAIL rc=$rc" > "$out/result"
fi
cat "$out/time" >> "$out/result"
head -n 1 "$out/result" | grep -q PASS
