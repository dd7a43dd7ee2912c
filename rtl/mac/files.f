rtl/mac/km_mac_pkg.sv
rtl/mac/km_tx_mac_pause.sv
rtl/mac/km_tx_mac_pack.sv
rtl/mac/km_tx_mac_ahead.sv
rtl/mac/km_tx_mac_done.sv
rtl/mac/km_tx_mac.sv
rtl/mac/km_rx_mac_align.sv
rtl/mac/km_rx_mac_stamp.sv
rtl/mac/km_rx_mac.sv
