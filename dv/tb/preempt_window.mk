# Frames cut for a PREEMPT entry whose frame is missing, with the frame behind them free to go
# between the cut frame's stream end and its done; cases from dv/tests/gen/gen_preempt_window.py.
TESTS += tb_preempt_window_10g tb_preempt_window_1g

run_tb_preempt_window_10g:
	$(call tb_run,tb_preempt_window_10g,$(TB_BENCH),preempt_window_10g.txt,+seed=93)

run_tb_preempt_window_1g:
	$(call tb_run,tb_preempt_window_1g,$(TB_BENCH),preempt_window_1g.txt,+seed=94)
