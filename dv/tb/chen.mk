# Channel disables under traffic: CH_EN cleared as the scheduler takes a lower frame, and during
# the settle passes; cases from dv/tests/gen/gen_chen.py.
TESTS += tb_chen_lower tb_chen_settle tb_chen_settle_flight

run_tb_chen_lower:
	$(call tb_run,tb_chen_lower,$(TB_BENCH),chen_lower.txt,+seed=81)

run_tb_chen_settle:
	$(call tb_run,tb_chen_settle,$(TB_BENCH),chen_settle.txt,+seed=82)

run_tb_chen_settle_flight:
	$(call tb_run,tb_chen_settle_flight,$(TB_FLIGHT),chen_settle_flight.txt,+seed=83)
