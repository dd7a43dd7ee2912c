# COMMIT_STATUS.TRANSITION polled across a commit whose TRANSITION ends before DONE, with
# old-rate frames inside TRANSITION (kept) and after it (adapter_drop); case from
# dv/tests/gen/gen_commit_transition.py.
TESTS += tb_commit_transition

run_tb_commit_transition:
	$(call tb_run,tb_commit_transition,$(TB_BENCH),commit_transition.txt,+seed=81)
