#!/bin/bash
# Proves with Yosys' SAT that each combinational cell a netlist uses has the same function in the
# PDK's Liberty as in its Verilog model. usage: cell_eq.sh <netlist.v> <out dir>
# The flops' Verilog models are UDP tables, which Yosys cannot read: not checked here.
set -u
netlist=$1; out=$2
cells=$(awk '/_ASAP7_75t_R /{print $1}' "$netlist" | sort -u | grep -v '^DFF')
[ -n "$cells" ] || { echo "cell_eq: no cells in $netlist"; exit 1; }
src=$FLOW_HOME/platforms/asap7/verilog/stdcell lib=$FLOW_HOME/platforms/asap7/lib/NLDM
libs="$lib/asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz $lib/asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz"
libs+=" $lib/asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz $lib/asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz"
models=
for group in AO INVBUF OA SIMPLE; do
  # Yosys reads neither the timing blocks (ifnone) nor the UDPs these files also carry
  sed -e '/^\s*specify/,/^\s*endspecify/d' -e '/^`ifdef _udp_def/,/^`endif/d' \
    "$src/asap7sc7p5t_${group}_RVT_TT_201020.v" > "$out/cells_$group.v"
  models+=" $out/cells_$group.v"
done
rm -f "$out"/cell_eq_*.txt
for cell in $cells; do
  printf '%s\n' "design -reset" "read_verilog$models" "hierarchy -top $cell" "rename $cell gold" \
    "read_liberty -ignore_miss_func -ignore_miss_dir $libs" "rename $cell gate" "proc" \
    "miter -equiv -make_assert -flatten gold gate miter" \
    "tee -o $out/cell_eq_$cell.txt sat -verify -prove-asserts miter"
done > "$out/cell_eq.ys"
yosys -q -l "$out/cell_eq.log" "$out/cell_eq.ys" > /dev/null 2>&1 || { echo "cell_eq: yosys failed"; exit 1; }
proven=0
for cell in $cells; do
  grep -q "SUCCESS" "$out/cell_eq_$cell.txt" 2>/dev/null || { echo "cell_eq: $cell differs"; exit 1; }
  proven=$((proven + 1))
done
echo "cell_eq: $proven combinational cell types, Liberty function = Verilog model"
