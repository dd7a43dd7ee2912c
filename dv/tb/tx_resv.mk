# Media reservation: RESERVE behind runs of SHUFFLE/PREEMPT entries under maximum-length lower
# frames, directed (10G) and random mode mixes at every rate; cases from gen_tx_resv.py.
TESTS += tb_tx_resv_hole tb_tx_resv_mix_10g tb_tx_resv_mix_1g tb_tx_resv_mix_100m

run_tb_tx_resv_hole:
	$(call tb_run,tb_tx_resv_hole,$(TB_BENCH),tx_resv_hole.txt,+seed=61)

run_tb_tx_resv_mix_10g:
	$(call tb_run,tb_tx_resv_mix_10g,$(TB_BENCH),tx_resv_mix_10g.txt,+seed=62)

run_tb_tx_resv_mix_1g:
	$(call tb_run,tb_tx_resv_mix_1g,$(TB_BENCH),tx_resv_mix_1g.txt,+seed=63)

run_tb_tx_resv_mix_100m:
	$(call tb_run,tb_tx_resv_mix_100m,$(TB_BENCH),tx_resv_mix_100m.txt,+seed=64)
