# Top-level receive policing and window-register tests (cases from dv/tests/gen/gen_police.py).
TESTS += tb_rx_bag_commit tb_rx_win8

# BAG 128 us -> 1 us at a commit with the sender at the new rate: no frame may be dropped
run_tb_rx_bag_commit:
	$(call tb_run,tb_rx_bag_commit,$(TB_BENCH),rx_bag_commit.txt,+seed=41)

# [R8] 8 open windows take back-to-back frames; the commit check refuses a 9th (code 8)
run_tb_rx_win8:
	$(call tb_run,tb_rx_win8,$(TB_BENCH),rx_win8.txt,+seed=42)
