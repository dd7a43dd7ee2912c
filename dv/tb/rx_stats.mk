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

# babbling TT and RC senders while the RX pools refuse every reservation
TESTS += tb_rx_babble_pool tb_rx_port_drops tb_tx_pause_station
run_tb_rx_babble_pool:
	$(call tb_run,tb_rx_babble_pool,$(TB_BENCH),rx_babble_pool.txt,+seed=74)

# wrong SFD and rx_er in the preamble on GMII and MII, old adapter after TRANSITION
run_tb_rx_port_drops:
	$(call tb_run,tb_rx_port_drops,$(TB_BENCH),rx_port_drops.txt,+seed=75)

# PAUSE to the station's unicast address, 64 to 1000 bytes
run_tb_tx_pause_station:
	$(call tb_run,tb_tx_pause_station,$(TB_BENCH),tx_pause_station.txt,+seed=76)

# READ_CLEAR reads of every VL and port counter under line-rate minimum frames
TESTS += tb_stats_clear
run_tb_stats_clear:
	$(call tb_run,tb_stats_clear,$(TB_BENCH),stats_clear.txt,+seed=77 +tbus_mon)

# diagnostic frame on both channels every 5 integration cycles, decoded by tshark from the
# pcap; interrupts of DIAG_SENT and of each commit outcome, RX_AVAIL masked
TESTS += tb_diag_irq tb_irq_sync
run_tb_diag_irq:
	VTEST_PCAP_ARGS=--nonempty $(call tb_run,tb_diag_irq,$(TB_BENCH),diag_irq.txt,+seed=78); rc=$$?; \
	python3 dv/tb/km_diag_check.py build/tb_diag_irq tb_diag_irq 3 100000 2 5 || { \
	  sed -i '1s/.*/FAIL pcap decode/' build/tb_diag_irq/result; rc=1; }; exit $$rc

# synchronization client: SYNC_CHANGE and RX_AVAIL raise irq_o, DIAG_SENT masked
run_tb_irq_sync:
	$(call tb_run,tb_irq_sync,$(TB_BENCH),irq_sync.txt,+seed=79)
