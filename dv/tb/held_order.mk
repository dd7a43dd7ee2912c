# Top-level tests of held frames in the sync roles: launch across a loss of sync and a rate
# change, PCF slots beside RESERVE TT entries (cases from dv/tests/gen/gen_held_order.py).
TESTS += tb_sync_loss_launch tb_pcf_tt_order

run_tb_sync_loss_launch:
	$(call tb_run,tb_sync_loss_launch,$(TB_BENCH),sync_loss_launch.txt,+seed=61)

run_tb_pcf_tt_order:
	$(call tb_run,tb_pcf_tt_order,$(TB_BENCH),pcf_tt_order.txt,+seed=62)
