# Port-rate changes at the edges of the transmit line: a block reset 300 ns after a 100M-to-10G
# swap with the old frames still on the MII pins, and a change on disabled ports with their MII
# transmit clocks stopped; cases from dv/tests/gen/gen_rate_edge.py.
TESTS += tb_rate_reset tb_rate_disabled

run_tb_rate_reset:
	$(call tb_run,tb_rate_reset,$(TB_BENCH),rate_reset.txt,+seed=131)

run_tb_rate_disabled:
	$(call tb_run,tb_rate_disabled,$(TB_BENCH),rate_disabled.txt,+seed=132)
