TESTS += unit_ing_check unit_ing_check_flight
# the unit's bound checker, once it has one
ING_CHECK_SRC = rtl/km_pkg.sv -f rtl/prim/files.f -f rtl/prim/chk.f rtl/rx/km_ing_pkg.sv \
  rtl/rx/km_vl_expiry.sv rtl/rx/km_vl_expiry_chk.sv rtl/rx/km_ing_check.sv \
  $(wildcard rtl/rx/km_ing_check_chk.sv) dv/unit/ing_check/tb_ing_check.sv
run_unit_ing_check:
	$(UNIT_VTEST) unit_ing_check tb_ing_check $(UNIT_OPT_O1) --timescale 1ns/1ps \
	  rtl/cfg/km_cfg_pkg_bench.sv $(ING_CHECK_SRC) -- +seed=31
# 1,024 VLs: the expiry sweep has 16 times the entries
run_unit_ing_check_flight:
	$(UNIT_VTEST) unit_ing_check_flight tb_ing_check $(UNIT_OPT_O1) --timescale 1ns/1ps \
	  rtl/cfg/km_cfg_pkg_flight.sv $(ING_CHECK_SRC) -- +seed=32
