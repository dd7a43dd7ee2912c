# Directed commit and host-interface tests (cases from dv/tests/gen/gen_commit_cases.py): a TT
# VL's first new dispatch staged at the swap; a target moved or refused within LEAD after a
# settle, or ended by a cycle-length write; copies added at a commit over the TT reference
# limit; host frames with a VL field past NUM_VL; host accesses during and right after reset.
TESTS += tb_commit_swap_pop tb_commit_move_lead tb_commit_recheck_lead tb_commit_cc_len \
  tb_commit_ref_limit tb_host_vl_range tb_wb_reset tb_wb_early_flight tb_commit_count

run_tb_commit_swap_pop:
	$(call tb_run,tb_commit_swap_pop,$(TB_BENCH),commit_swap_pop.txt,+seed=71)

run_tb_commit_move_lead:
	$(call tb_run,tb_commit_move_lead,$(TB_BENCH),commit_move_lead.txt,+seed=72)

run_tb_commit_recheck_lead:
	$(call tb_run,tb_commit_recheck_lead,$(TB_BENCH),commit_recheck_lead.txt,+seed=73)

run_tb_host_vl_range:
	$(call tb_run,tb_host_vl_range,$(TB_BENCH),host_vl_range.txt,+seed=74)

# the Wishbone master keeps running through the block's reset
run_tb_wb_reset:
	$(call tb_run,tb_wb_reset,$(TB_BENCH),wb_reset.txt,+seed=75 +wb_live_reset)

# flight: the VL-table clear after reset (1,024 cycles) outlasts the table-bus timeout
run_tb_wb_early_flight:
	$(call tb_run,tb_wb_early_flight,$(TB_FLIGHT),wb_early.txt,+seed=76)

run_tb_commit_ref_limit:
	$(call tb_run,tb_commit_ref_limit,$(TB_BENCH),commit_ref_limit.txt,+seed=77)

run_tb_commit_cc_len:
	$(call tb_run,tb_commit_cc_len,$(TB_BENCH),commit_cc_len.txt,+seed=78)

# images with a dispatch or acceptance count one past the table: codes 2 and 5 with the channel
run_tb_commit_count:
	$(call tb_run,tb_commit_count,$(TB_BENCH),commit_count.txt,+seed=79)
