TESTS += unit_redundancy unit_redundancy_flight
REDUNDANCY_SRC = rtl/km_pkg.sv -f rtl/prim/files.f -f rtl/prim/chk.f rtl/rx/km_ing_pkg.sv \
  rtl/rx/km_red_vltab.sv rtl/rx/km_vl_expiry.sv rtl/rx/km_vl_expiry_chk.sv \
  rtl/rx/km_redundancy.sv \
  $(wildcard rtl/rx/km_redundancy_chk.sv) dv/unit/redundancy/tb_redundancy.sv
run_unit_redundancy:
	$(UNIT_VTEST) unit_redundancy tb_redundancy $(UNIT_OPT_O0) --timescale 1ns/1ps \
	  rtl/cfg/km_cfg_pkg_bench.sv $(REDUNDANCY_SRC) -- +seed=41
# three channels and 1,024 VLs: ties of three, a sweep pass 16 times longer
run_unit_redundancy_flight:
	$(UNIT_VTEST) unit_redundancy_flight tb_redundancy $(UNIT_OPT_O1) --timescale 1ns/1ps \
	  rtl/cfg/km_cfg_pkg_flight.sv $(REDUNDANCY_SRC) -- +seed=42
