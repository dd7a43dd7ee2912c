TESTS += unit_ing_check
# the unit's bound checker, once it has one
ING_CHECK_CHK := $(wildcard rtl/rx/km_ing_check_chk.sv)
run_unit_ing_check:
	dv/scripts/vtest.sh unit_ing_check tb_ing_check --timescale 1ns/1ps rtl/cfg/km_cfg_pkg_bench.sv \
	  rtl/km_pkg.sv -f rtl/prim/files.f -f rtl/prim/chk.f rtl/rx/km_ing_pkg.sv \
	  rtl/rx/km_ing_check.sv $(ING_CHECK_CHK) dv/unit/ing_check/tb_ing_check.sv -- +seed=31
