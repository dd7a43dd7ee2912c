# Shared by gate_test.sh and gate_x.sh: the bench netlist of make synth CFG=bench.

# gate_netlist <out dir>: prints the Verilog netlist's path; GATE_NETLIST overrides. From the
# flow's 1_2_yosys.v, else written from 1_synth.odb by OpenROAD. Fails when there is neither.
gate_netlist() {
  local out=$1 res=build/synth_bench/results/asap7/km_bench/base
  if [ -n "${GATE_NETLIST:-}" ]; then
    [ -f "$GATE_NETLIST" ] || { echo "no netlist at GATE_NETLIST=$GATE_NETLIST" >&2; return 1; }
    echo "$GATE_NETLIST"
  elif [ -f "$res/1_2_yosys.v" ]; then
    echo "$res/1_2_yosys.v"
  elif [ -f "$res/1_synth.odb" ]; then
    printf 'read_db %s\nwrite_verilog %s\n' "$res/1_synth.odb" "$out/km_bench_synth.v" \
      > "$out/write_verilog.tcl"
    openroad -exit -no_init -no_splash "$out/write_verilog.tcl" > "$out/write_verilog.log" 2>&1 &&
      [ -f "$out/km_bench_synth.v" ] || { echo "openroad write_verilog failed" >&2; return 1; }
    echo "$out/km_bench_synth.v"
  else
    echo "no bench netlist in $res: run make synth CFG=bench first" >&2; return 1
  fi
}

# the ASAP7 standard-cell models, read where the flow installs them
GATE_CELLS=$(ls "${FLOW_HOME:?FLOW_HOME not set}"/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)
