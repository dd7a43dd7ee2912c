# Shared receive VL table, free lists and release pipeline under load (cases from
# dv/tests/gen/gen_ram_map.py): back-to-back minimum VL frames on every channel at 10 Gbit/s.
TESTS += tb_vlt_runts tb_vlt_runts_flight tb_vlt_jit_read tb_vlt_jit_read_flight tb_vlt_commit \
  tb_pool_pop_rate tb_pool_pop_rate_flight tb_pool_release

run_tb_vlt_runts:
	$(call tb_run,tb_vlt_runts,$(TB_BENCH),vlt_runts.txt,+seed=111)

run_tb_vlt_runts_flight:
	$(call tb_run,tb_vlt_runts_flight,$(TB_FLIGHT),vlt_runts_flight.txt,+seed=112)

# shadow VL words read back under traffic; every VL-table read on the table bus within
# TBUS_TIMEOUT (+vl_tbus_mon)
run_tb_vlt_jit_read:
	$(call tb_run,tb_vlt_jit_read,$(TB_BENCH),vlt_jit_read.txt,+seed=113 +vl_tbus_mon)

run_tb_vlt_jit_read_flight:
	$(call tb_run,tb_vlt_jit_read_flight,$(TB_FLIGHT),vlt_jit_read_flight.txt,+seed=118 +vl_tbus_mon)

run_tb_vlt_commit:
	$(call tb_run,tb_vlt_commit,$(TB_BENCH),vlt_commit.txt,+seed=114 +vl_tbus_mon)

run_tb_pool_pop_rate:
	$(call tb_run,tb_pool_pop_rate,$(TB_BENCH),pool_pop_rate.txt,+seed=115)

run_tb_pool_pop_rate_flight:
	$(call tb_run,tb_pool_pop_rate_flight,$(TB_FLIGHT),pool_pop_rate_flight.txt,+seed=116)

run_tb_pool_release:
	$(call tb_run,tb_pool_release,$(TB_BENCH),pool_release.txt,+seed=117)
