TESTS += unit_sync_engine unit_sync_engine_flight
SYNC_ENGINE_SRC = -f rtl/prim/files.f -f rtl/prim/chk.f -f rtl/time/files.f -f rtl/time/chk.f \
  dv/unit/sync_engine/km_sync_ref_pkg.sv dv/unit/sync_engine/tb_sync_engine.sv
run_unit_sync_engine:
	$(UNIT_VTEST) unit_sync_engine tb_sync_engine $(UNIT_OPT_O0) \
	  rtl/cfg/km_cfg_pkg_bench.sv rtl/km_pkg.sv $(SYNC_ENGINE_SRC) -- +seed=23
# three channels: the median of three in-schedule INs
run_unit_sync_engine_flight:
	$(UNIT_VTEST) unit_sync_engine_flight tb_sync_engine $(UNIT_OPT_O0) \
	  rtl/cfg/km_cfg_pkg_flight.sv rtl/km_pkg.sv $(SYNC_ENGINE_SRC) -- +seed=23
