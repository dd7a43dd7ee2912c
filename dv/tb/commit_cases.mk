# Directed commit tests (cases from dv/tests/gen/gen_commit_cases.py): a TT VL's first new
# dispatch staged at the swap; a target moved or refused within LEAD after a settle.
TESTS += tb_commit_swap_pop tb_commit_move_lead tb_commit_recheck_lead

run_tb_commit_swap_pop:
	$(call tb_run,tb_commit_swap_pop,$(TB_BENCH),commit_swap_pop.txt,+seed=71)

run_tb_commit_move_lead:
	$(call tb_run,tb_commit_move_lead,$(TB_BENCH),commit_move_lead.txt,+seed=72)

run_tb_commit_recheck_lead:
	$(call tb_run,tb_commit_recheck_lead,$(TB_BENCH),commit_recheck_lead.txt,+seed=73)
