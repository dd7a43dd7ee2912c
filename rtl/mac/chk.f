rtl/mac/km_tx_mac_chk.sv
rtl/mac/km_tx_mac_ahead_chk.sv
rtl/mac/km_rx_mac_chk.sv
