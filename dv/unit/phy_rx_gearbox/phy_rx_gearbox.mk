# km_phy_rx_gearbox unit bench: GMII/MII receive entries to XGMII words.
TESTS += unit_phy_rx_gearbox
run_unit_phy_rx_gearbox:
	$(UNIT_VTEST) unit_phy_rx_gearbox tb_phy_rx_gearbox $(UNIT_OPT_O0) --timescale 1ns/1ps \
	  rtl/cfg/km_cfg_pkg_bench.sv rtl/km_pkg.sv rtl/phy/km_phy_pkg.sv rtl/phy/km_phy_rx_gearbox.sv \
	  rtl/phy/km_phy_rx_gearbox_chk.sv dv/unit/phy_rx_gearbox/tb_phy_rx_gearbox.sv -- +seed=4
