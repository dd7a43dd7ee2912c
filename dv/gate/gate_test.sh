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
# With the cells as modules, Verilator's build ran out of this machine's memory (108 min in
# V3Inline at 4.7 GB, then past 7.3 GB): Yosys flattens the netlist, the cells' functions taken
# from the PDK's Liberty (TT, RVT). Every net of the netlist keeps its name, so the probes hold.
dv/gate/cell_eq.sh "$out/km_top_netlist.v" "$out" | tee -a "$out/netlist.txt"
[ "${PIPESTATUS[0]}" = 0 ] || fail "cell functions: Liberty and Verilog models differ or unchecked"
lib=$FLOW_HOME/platforms/asap7/lib/NLDM
{
  echo "read_liberty -ignore_miss_func -ignore_miss_dir $lib/asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz" \
    "$lib/asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz $lib/asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz" \
    "$lib/asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz $lib/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib"
  echo "read_verilog -sv -lib" dv/macro/fake*.sv  # the macros stay instances of their models
  echo "read_verilog $out/km_top_netlist.v"
  echo "hierarchy -top km_top_netlist"
  echo "setattr -set keep 1 km_top_netlist/w:*"
  echo "flatten -noscopeinfo"
  echo "opt_clean -purge"  # drops the cells' pin wires and the Liberty's unread second flop state
  echo "stat"
  echo "write_verilog -noattr $out/km_top_flat.v"
} > "$out/flatten.ys"
yosys -q -l "$out/flatten.log" "$out/flatten.ys" > /dev/null 2>&1 || fail "yosys flatten (see $out/flatten.log)"
# the checksum in a define puts the netlist into vtest.sh's build stamp
sum=$(md5sum "$out/km_top_flat.v" | cut -c1-12)
# shellcheck disable=SC2086  # word lists from make
VTEST_OBJ=$out/obj VTEST_TIMEOUT=${GATE_TIMEOUT:-14400} \
  VTEST_VFLAGS="--output-split 20000 --output-split-cfuncs 2000" \
  dv/scripts/vtest.sh gate_test km_tb_top -Wno-SPECIFYIGN +define+KM_GATE_NETLIST=$sum $time_def \
  +incdir+$out rtl/cfg/km_cfg_pkg_bench.sv rtl/km_pkg.sv \
  -f dv/macro/files.f "$out/km_top_flat.v" dv/gate/km_gate_top.sv \
  $GATE_TB_SV $GATE_TB_C $GATE_TB_FLAGS -- \
  +test=gate_test +outdir=$out +case=dv/tests/cases/be_loop.txt +seed=11 +km_macro_random
rc=$?
cat "$out/probes.txt" >> "$out/result"
exit $rc
