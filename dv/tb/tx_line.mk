# Transmit line: media reservation behind runs of SHUFFLE/PREEMPT entries under maximum-length
# lower frames (directed at 10G, random mode mixes at every rate), lateness counters, IFG of
# back-to-back held frames, BAG across a commit, lead against the port rate; cases from
# dv/tests/gen/gen_tx_line.py.
TESTS += tb_tx_resv_hole tb_tx_resv_mix_10g tb_tx_resv_mix_1g tb_tx_resv_mix_100m tb_tx_late \
  tb_tx_late_cut tb_tx_ifg_dic tb_tx_bag_commit tb_tx_lead_100m tb_tx_lead_short tb_tx_lead_edge \
  tb_tx_lead_commit tb_tx_free_by_check tb_tx_lead_edge_1g tb_tx_lead_cycle

run_tb_tx_resv_hole:
	$(call tb_run,tb_tx_resv_hole,$(TB_BENCH),tx_resv_hole.txt,+seed=61)

run_tb_tx_resv_mix_10g:
	$(call tb_run,tb_tx_resv_mix_10g,$(TB_BENCH),tx_resv_mix_10g.txt,+seed=62)

run_tb_tx_resv_mix_1g:
	$(call tb_run,tb_tx_resv_mix_1g,$(TB_BENCH),tx_resv_mix_1g.txt,+seed=63)

run_tb_tx_resv_mix_100m:
	$(call tb_run,tb_tx_resv_mix_100m,$(TB_BENCH),tx_resv_mix_100m.txt,+seed=64)

run_tb_tx_late:
	$(call tb_run,tb_tx_late,$(TB_BENCH),tx_late.txt,+seed=65)

run_tb_tx_late_cut:
	$(call tb_run,tb_tx_late_cut,$(TB_BENCH),tx_late_cut.txt,+seed=72)

run_tb_tx_ifg_dic:
	$(call tb_run,tb_tx_ifg_dic,$(TB_BENCH),tx_ifg_dic.txt,+seed=66)

run_tb_tx_bag_commit:
	$(call tb_run,tb_tx_bag_commit,$(TB_BENCH),tx_bag_commit.txt,+seed=67)

run_tb_tx_lead_100m:
	$(call tb_run,tb_tx_lead_100m,$(TB_BENCH),tx_lead_100m.txt,+seed=68)

run_tb_tx_lead_short:
	$(call tb_run,tb_tx_lead_short,$(TB_BENCH),tx_lead_short.txt,+seed=69)

run_tb_tx_lead_edge:
	$(call tb_run,tb_tx_lead_edge,$(TB_BENCH),tx_lead_edge.txt,+seed=70)

run_tb_tx_lead_commit:
	$(call tb_run,tb_tx_lead_commit,$(TB_BENCH),tx_lead_commit.txt,+seed=71)

run_tb_tx_lead_edge_1g:
	$(call tb_run,tb_tx_lead_edge_1g,$(TB_BENCH),tx_lead_edge_1g.txt,+seed=74)

run_tb_tx_lead_cycle:
	$(call tb_run,tb_tx_lead_cycle,$(TB_BENCH),tx_lead_cycle.txt,+seed=75)

run_tb_tx_free_by_check:
	$(call tb_run,tb_tx_free_by_check,$(TB_BENCH),tx_free_by_check.txt,+seed=73)

# free-by words at the dmin edge: 1 ns past the rule refused (code 15), the exact words accepted
TESTS += tb_tx_free_by_edge_1g tb_tx_free_by_edge
run_tb_tx_free_by_edge_1g:
	$(call tb_run,tb_tx_free_by_edge_1g,$(TB_BENCH),tx_free_by_edge_1g.txt,+seed=81)

run_tb_tx_free_by_edge:
	$(call tb_run,tb_tx_free_by_edge,$(TB_BENCH),tx_free_by_edge.txt,+seed=82)
