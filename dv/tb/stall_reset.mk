# Host frames stalled across a commit, commits across a loss of synchronization, and block
# resets under TT and RC traffic (cases from dv/tests/gen/gen_stall_reset.py).
TESTS += tb_stall_commit tb_commit_sync_lost tb_commit_sync_return tb_commit_sync_frozen \
  tb_commit_sync_frozen_mid tb_reset_tt_rc tb_reset_armed tb_reset_transition \
  tb_reset_integrate

run_tb_stall_commit:
	$(call tb_run,tb_stall_commit,$(TB_BENCH),stall_commit.txt,+seed=81)

run_tb_commit_sync_lost:
	$(call tb_run,tb_commit_sync_lost,$(TB_BENCH),commit_sync_lost.txt,+seed=82)

run_tb_commit_sync_return:
	$(call tb_run,tb_commit_sync_return,$(TB_BENCH),commit_sync_return.txt,+seed=83)

run_tb_commit_sync_frozen:
	$(call tb_run,tb_commit_sync_frozen,$(TB_BENCH),commit_sync_frozen.txt,+seed=84)

run_tb_reset_tt_rc:
	$(call tb_run,tb_reset_tt_rc,$(TB_BENCH),reset_tt_rc.txt,+seed=85)

run_tb_reset_armed:
	$(call tb_run,tb_reset_armed,$(TB_BENCH),reset_armed.txt,+seed=86)

run_tb_reset_transition:
	$(call tb_run,tb_reset_transition,$(TB_BENCH),reset_transition.txt,+seed=87)

run_tb_reset_integrate:
	$(call tb_run,tb_reset_integrate,$(TB_BENCH),reset_integrate.txt,+seed=88)

run_tb_commit_sync_frozen_mid:
	$(call tb_run,tb_commit_sync_frozen_mid,$(TB_BENCH),commit_sync_frozen_mid.txt,+seed=89)
