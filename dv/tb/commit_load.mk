# Commit target under full load (cases from dv/tests/gen/gen_commit_load.py): commits that switch
# on their named cycle counted against 50 (flight 20), line load per channel against 90 %.
TESTS += tb_commit_load tb_commit_load_flight

run_tb_commit_load:
	$(call tb_run,tb_commit_load,$(TB_BENCH),commit_load.txt,+seed=61)

run_tb_commit_load_flight:
	$(call tb_run,tb_commit_load_flight,$(TB_FLIGHT),commit_load_flight.txt,+seed=62)
