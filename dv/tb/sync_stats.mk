# Synchronization-client commit and cycle-start tests and the statistics load test (cases from
# dv/tests/gen/gen_sync_stats.py).
TESTS += tb_commit_cycle_load tb_sync_cc_start tb_stats_load tb_stats_load_flight

# a commit armed, then an integration on a far cycle number: late error on the re-check [S4]
run_tb_commit_cycle_load:
	$(call tb_run,tb_commit_cycle_load,$(TB_BENCH),commit_cycle_load.txt,+seed=51)

# integration on IC 13 with CC_LOG2 = 3: everything waits for the first boundary [S7]
run_tb_sync_cc_start:
	$(call tb_run,tb_sync_cc_start,$(TB_BENCH),sync_cc_start.txt,+seed=52)

# per-VL counter reads under line-rate minimum frames both ways [R5]
run_tb_stats_load:
	$(call tb_run,tb_stats_load,$(TB_BENCH),stats_load.txt,+seed=53 +tbus_mon)

# the same on the flight configuration's three channels
run_tb_stats_load_flight:
	$(call tb_run,tb_stats_load_flight,$(TB_FLIGHT),stats_load_flight.txt,+seed=53 +tbus_mon)
