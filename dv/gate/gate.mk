# Gate-level runs of the bench netlist (make synth CFG=bench), outside CI: gate_test runs
# tb_be_loop's case on it in Verilator, gate_x checks from X in Icarus that every control output
# is known after reset (GATE_UNIT=<module>: one unit's own netlist instead).
.PHONY: gate_test gate_x

# monitors of design internals, which a netlist does not keep (km_tb_top leaves them out too)
TB_GATE_SKIP := dv/tb/km_tb_preempt_mon.sv

gate_test:
	GATE_TB_SV="$(filter-out $(TB_GATE_SKIP),$(TB_SV))" GATE_TB_C="$(TB_C)" \
	  GATE_TB_FLAGS="$(filter-out +define+KM_TB_TIME_PATH=%,$(TB_FLAGS))" dv/gate/gate_test.sh

gate_x:
	dv/gate/gate_x.sh
