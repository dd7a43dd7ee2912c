# Receive path and statistics: rate changes under TT windows, SN resynchronization, fragments,
# port drop counters, PAUSE, counter clear, diagnostic frame and interrupts (cases from
# dv/tests/gen/gen_rx_stats.py).
TESTS += tb_rx_rate_tt

# every ordered rate pair on ch1 with a TT frame first after the boundary; ch0 at 100M from reset
run_tb_rx_rate_tt:
	$(call tb_run,tb_rx_rate_tt,$(TB_BENCH),rx_rate_tt.txt,+seed=71)

# fragments of 1-5 bytes and runts with good and bad FCS at 10G and 1G, then at 100M
TESTS += tb_rx_frag tb_rx_frag_mii
run_tb_rx_frag:
	$(call tb_run,tb_rx_frag,$(TB_BENCH),rx_frag.txt,+seed=72)

run_tb_rx_frag_mii:
	$(call tb_run,tb_rx_frag_mii,$(TB_BENCH),rx_frag_mii.txt,+seed=73)
