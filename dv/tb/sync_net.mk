# Top-level synchronization tests against the network model (cases from
# dv/tests/gen/gen_sync_net.py): faulty and degraded masters, selection per channel, host
# corrections, and the 40 ns target through switch queues and compression masters.
SYNC_FAULTY := $(foreach k,early late,$(foreach c,0 1,$(foreach p,p100 m100,\
  tb_sync_faulty_$(k)_ch$(c)_$(p))))
SYNC_MEAS := tb_sync_net_queue_p100 tb_sync_net_queue_m100 tb_sync_net_cm_p100 tb_sync_net_cm_m100
TESTS += $(SYNC_FAULTY) tb_sync_prio_degraded tb_sync_sel_member tb_sync_sel_mean tb_host_corr \
  $(SYNC_MEAS) tb_sync_join tb_sync_clique tb_sync_cold_sm

# the block's clock offset and the case file from the test name
sync_ppm = $(if $(findstring _m100,$(1)),-100,100)
sync_case = $(patsubst tb_%,%,$(subst _p100,,$(subst _m100,,$(1)))).txt

# a faulty SM with fewer membership bits 100 ns early or late on either channel, the block's
# clock at +-100 ppm: integration on the good SM, no clique restart, no loss of cycles
$(addprefix run_,$(SYNC_FAULTY)): run_%:
	$(call tb_run,$*,$(TB_BENCH),$(call sync_case,$*),+seed=61 +ppm0=$(call sync_ppm,$*))

run_tb_sync_prio_degraded:
	$(call tb_run,tb_sync_prio_degraded,$(TB_BENCH),sync_prio_degraded.txt,+seed=62 +ppm0=100)

run_tb_sync_sel_member:
	$(call tb_run,tb_sync_sel_member,$(TB_BENCH),sync_sel_member.txt,+seed=63 +ppm0=100)

run_tb_sync_sel_mean:
	$(call tb_run,tb_sync_sel_mean,$(TB_BENCH),sync_sel_mean.txt,+seed=64 +ppm0=-100)

run_tb_host_corr:
	$(call tb_run,tb_host_corr,$(TB_BENCH),host_corr.txt,+seed=65)

# MEASURED synchronized time against global time (the peer SMs' mean clock) after 100 cycles
$(addprefix run_,$(SYNC_MEAS)): run_%:
	$(call tb_run,$*,$(TB_BENCH),$(call sync_case,$*),+seed=66 +ppm0=$(call sync_ppm,$*))

# the block as SC joining a running cluster 500 us after its SMs started
run_tb_sync_join:
	$(call tb_run,tb_sync_join,$(TB_BENCH),sync_join.txt,+seed=67 +ppm0=-100)

# the cluster steps 500 ns without the block: clique detected, integration again
run_tb_sync_clique:
	$(call tb_run,tb_sync_clique,$(TB_BENCH),sync_clique.txt,+seed=68 +ppm0=100)

# the block as SM in a cold start (CS, CA) with peer SMs and compression masters
run_tb_sync_cold_sm:
	$(call tb_run,tb_sync_cold_sm,$(TB_BENCH),sync_cold_sm.txt,+seed=69 +ppm0=100)
