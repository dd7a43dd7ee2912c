#!/bin/bash
# The bench netlist under the top-level testbench in Verilator (vtest.sh): tb_be_loop's case.
# Environment from dv/gate/gate.mk: GATE_TB_SV, GATE_TB_C, GATE_TB_FLAGS. Writes build/gate_test.
set -u
out=build/gate_test
mkdir -p "$out"
fail() { echo "FAIL $1" > "$out/result"; echo "gate_test: $1"; exit 1; }
source dv/gate/netlist.sh || fail "FLOW_HOME not set"
netlist=$(gate_netlist "$out" 2> "$out/netlist.err") || fail "$(cat "$out/netlist.err")"
echo "netlist: $netlist ($(grep -c '_ASAP7_75t_R ' "$netlist") cells)" | tee "$out/netlist.txt"
# the testbench instantiates km_top: the netlist's module is renamed for km_gate_top.sv's stand-in
sed -E 's/^module km_top\b/module km_top_netlist/' "$netlist" > "$out/km_top_netlist.v"
grep -Eq '^module km_top_netlist\b' "$out/km_top_netlist.v" || fail "no module km_top in $netlist"
python3 dv/gate/probes.py "$out/km_top_netlist.v" "$out" | tee -a "$out/netlist.txt"
case ${PIPESTATUS[0]} in
  0) time_def=+define+KM_TB_TIME_PATH=u_dut.time_all_time ;;
  3) time_def= ;;  # the time base's ns bits are not all in the netlist: local time estimated
  *) fail "probe search" ;;
esac
# the checksum in a define puts the netlist into vtest.sh's build stamp
sum=$(md5sum "$out/km_top_netlist.v" | cut -c1-12)
# shellcheck disable=SC2086  # word lists from make
VTEST_OBJ=$out/obj VTEST_TIMEOUT=${GATE_TIMEOUT:-14400} \
  dv/scripts/vtest.sh gate_test km_tb_top -Wno-SPECIFYIGN +define+KM_GATE_NETLIST=$sum $time_def \
  +incdir+$out rtl/cfg/km_cfg_pkg_bench.sv rtl/km_pkg.sv \
  -f dv/macro/files.f $GATE_CELLS "$out/km_top_netlist.v" dv/gate/km_gate_top.sv \
  $GATE_TB_SV $GATE_TB_C $GATE_TB_FLAGS -- \
  +test=gate_test +outdir=$out +case=dv/tests/cases/be_loop.txt +seed=11 +km_macro_random
rc=$?
cat "$out/probes.txt" >> "$out/result"
exit $rc
