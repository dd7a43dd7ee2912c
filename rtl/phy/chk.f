rtl/phy/km_phy_clk_mon_chk.sv
rtl/phy/km_phy_tx_gate_chk.sv
rtl/phy/km_phy_tx_chk.sv
rtl/phy/km_phy_tx_gearbox_chk.sv
rtl/phy/km_phy_rx_gearbox_chk.sv
rtl/phy/km_phy_rx_mux_chk.sv
rtl/phy/km_phy_if_chk.sv
