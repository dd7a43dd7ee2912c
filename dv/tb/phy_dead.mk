# Dead PHY clocks and receive frames on the cable across a rate change (cases from
# dv/tests/gen/gen_phy_dead.py).
TESTS += tb_phy_dead_tx tb_phy_dead_rx tb_rx_rate_cable tb_rx_rate_cable0

run_tb_phy_dead_tx:
	$(call tb_run,tb_phy_dead_tx,$(TB_BENCH),phy_dead_tx.txt,+seed=61)

run_tb_phy_dead_rx:
	$(call tb_run,tb_phy_dead_rx,$(TB_BENCH),phy_dead_rx.txt,+seed=62)

# the partner changes rate at the boundary behind 500 ns of cable, then without cable delay
run_tb_rx_rate_cable:
	$(call tb_run,tb_rx_rate_cable,$(TB_BENCH),rx_rate_cable.txt,+seed=63)

run_tb_rx_rate_cable0:
	$(call tb_run,tb_rx_rate_cable0,$(TB_BENCH),rx_rate_cable0.txt,+seed=64)
