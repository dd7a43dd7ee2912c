# PAUSE reaction corner cases: short BE frames under a swept PAUSE; port-rate commits with an old-rate
# TT frame across the boundary, BE behind it and a PAUSE ending after the swap; a return to the old
# rate (tb_pause_rate_back). Cases from dv/tests/gen/gen_pause_corner.py; rate cases: opt pin_ifg.
TESTS += tb_pause_short_10g tb_pause_short_1g tb_pause_rate_1g tb_pause_rate_100m
TESTS += tb_pause_rate_10g_1g tb_pause_rate_1g_100m tb_pause_rate_100m_1g tb_pause_rate_back

run_tb_pause_short_10g:
	$(call tb_run,tb_pause_short_10g,$(TB_BENCH),pause_short_10g.txt,+seed=121)

run_tb_pause_short_1g:
	$(call tb_run,tb_pause_short_1g,$(TB_BENCH),pause_short_1g.txt,+seed=122)

run_tb_pause_rate_1g:
	$(call tb_run,tb_pause_rate_1g,$(TB_BENCH),pause_rate_1g.txt,+seed=123)

run_tb_pause_rate_100m:
	$(call tb_run,tb_pause_rate_100m,$(TB_BENCH),pause_rate_100m.txt,+seed=124)

run_tb_pause_rate_10g_1g:
	$(call tb_run,tb_pause_rate_10g_1g,$(TB_BENCH),pause_rate_10g_1g.txt,+seed=125)

run_tb_pause_rate_1g_100m:
	$(call tb_run,tb_pause_rate_1g_100m,$(TB_BENCH),pause_rate_1g_100m.txt,+seed=127)

run_tb_pause_rate_100m_1g:
	$(call tb_run,tb_pause_rate_100m_1g,$(TB_BENCH),pause_rate_100m_1g.txt,+seed=128)

run_tb_pause_rate_back:
	$(call tb_run,tb_pause_rate_back,$(TB_BENCH),pause_rate_back.txt,+seed=129)
