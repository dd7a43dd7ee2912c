rtl/phy/km_phy_pkg.sv
rtl/phy/km_phy_clk_mon.sv
rtl/phy/km_phy_tx_gate.sv
rtl/phy/km_phy_xgmii_tx.sv
rtl/phy/km_phy_byte_tx.sv
rtl/phy/km_phy_tx_gearbox.sv
rtl/phy/km_phy_xgmii_rx.sv
rtl/phy/km_phy_gmii_rx.sv
rtl/phy/km_phy_mii_rx.sv
rtl/phy/km_phy_rx_gearbox.sv
rtl/phy/km_phy_rx_mux.sv
rtl/phy/km_phy_if_tx.sv
rtl/phy/km_phy_if_rx.sv
rtl/phy/km_phy_if.sv
