# Lower-frame wait after a port-rate change to 10G, by the old frame's FCS lane: 100M (ch0) and
# 1G (ch1) TT frames across the boundary with a BE frame behind; case from
# dv/tests/gen/gen_rate_wait.py.
TESTS += tb_rate_wait_lane

run_tb_rate_wait_lane:
	$(call tb_run,tb_rate_wait_lane,$(TB_BENCH),rate_wait_lane.txt,+seed=133)
