# PAUSE swept across the decisions of back-to-back BE bursts on both channels: no BE start later
# than the reaction bound after the PAUSE end, release within it after the hold, worst MEASURED;
# cases from dv/tests/gen/gen_pause_sweep.py.
TESTS += tb_pause_sweep_1g tb_pause_sweep_100m tb_pause_sweep_10g

run_tb_pause_sweep_1g:
	$(call tb_run,tb_pause_sweep_1g,$(TB_BENCH),pause_sweep_1g.txt,+seed=101)

run_tb_pause_sweep_100m:
	$(call tb_run,tb_pause_sweep_100m,$(TB_BENCH),pause_sweep_100m.txt,+seed=102)

run_tb_pause_sweep_10g:
	$(call tb_run,tb_pause_sweep_10g,$(TB_BENCH),pause_sweep_10g.txt,+seed=103)
