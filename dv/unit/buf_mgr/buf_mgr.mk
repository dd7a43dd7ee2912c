# km_buf_mgr unit bench, bench and flight configurations; TT pops at the dispatch rate, and one
# stress run with TT pops over it (_overrate), where a_settle_cycles is off and the bench reports
# the longest settle against SETTLE_MAX.
BUF_MGR_TB := dv/unit/buf_mgr/tb_buf_mgr_model_pkg.sv dv/unit/buf_mgr/tb_buf_mgr.sv
BUF_MGR_RTL := rtl/km_pkg.sv -f rtl/prim/files.f -f rtl/buf/files.f -f rtl/prim/chk.f \
  -f rtl/buf/chk.f --timescale 1ps/1ps

TESTS += unit_buf_mgr
run_unit_buf_mgr:
	VTEST_OBJ=build/unit_buf_mgr_obj $(UNIT_VTEST) unit_buf_mgr tb_buf_mgr $(UNIT_OPT_O0) \
	  rtl/cfg/km_cfg_pkg_bench.sv $(BUF_MGR_RTL) $(BUF_MGR_TB) -- +seed=5

TESTS += unit_buf_mgr_flight
run_unit_buf_mgr_flight:
	VTEST_OBJ=build/unit_buf_mgr_flight_obj $(UNIT_VTEST) unit_buf_mgr_flight tb_buf_mgr \
	  $(UNIT_OPT_O0) rtl/cfg/km_cfg_pkg_flight.sv $(BUF_MGR_RTL) $(BUF_MGR_TB) -- +seed=9

TESTS += unit_buf_mgr_overrate
run_unit_buf_mgr_overrate:
	VTEST_OBJ=build/unit_buf_mgr_obj $(UNIT_VTEST) unit_buf_mgr_overrate tb_buf_mgr $(UNIT_OPT_O0) \
	  rtl/cfg/km_cfg_pkg_bench.sv $(BUF_MGR_RTL) $(BUF_MGR_TB) -- +seed=5 +overrate \
	  +km_settle_cycles_off

# other seeds by hand: make run_unit_buf_mgr_s<seed> (bench configuration)
run_unit_buf_mgr_s%:
	VTEST_OBJ=build/unit_buf_mgr_obj $(UNIT_VTEST) unit_buf_mgr_s$* tb_buf_mgr $(UNIT_OPT_O0) \
	  rtl/cfg/km_cfg_pkg_bench.sv $(BUF_MGR_RTL) $(BUF_MGR_TB) -- +seed=$*
