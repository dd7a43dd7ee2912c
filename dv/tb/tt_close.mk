# TT pops above one per dmin across commit settles (case from dv/tests/gen/gen_tt_close.py):
# clusters of RESERVE entries 3 ns apart, mostly empty VLs, both channels at 10G under RC and BE
# load, six commits armed across it; every TT frame within the 16 ns XGMII window, assertions on.
TESTS += tb_tt_dense_commit

run_tb_tt_dense_commit:
	$(call tb_run,tb_tt_dense_commit,$(TB_BENCH),tt_dense_commit.txt,+seed=81)
