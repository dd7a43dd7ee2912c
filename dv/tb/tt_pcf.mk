# Top-level tests of a TT VL moving at a commit and of the block as synchronization master
# (cases from dv/tests/gen/gen_tt_pcf.py).
TESTS += tb_tt_move tb_pcf_rc_jitter tb_sm_dispatch

run_tb_tt_move:
	$(call tb_run,tb_tt_move,$(TB_BENCH),tt_move.txt,+seed=51)

# flight: the bench's 256 cells cannot hold ten maximum RC frames beside the RX reservations
run_tb_pcf_rc_jitter:
	$(call tb_run,tb_pcf_rc_jitter,$(TB_FLIGHT),pcf_rc_jitter.txt,+seed=52)

run_tb_sm_dispatch:
	$(call tb_run,tb_sm_dispatch,$(TB_BENCH),sm_dispatch.txt,+seed=53)
