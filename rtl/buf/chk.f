rtl/buf/km_buf_sram_chk.sv
rtl/buf/km_buf_cells_chk.sv
rtl/buf/km_buf_lq_chk.sv
rtl/buf/km_buf_txq_chk.sv
rtl/buf/km_buf_rxw_chk.sv
rtl/buf/km_buf_mgr_chk.sv
rtl/buf/km_buf_settle_chk.sv
