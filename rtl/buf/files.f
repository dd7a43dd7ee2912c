rtl/buf/km_buf_pkg.sv
rtl/buf/km_buf_rr.sv
rtl/buf/km_buf_arb2.sv
rtl/buf/km_buf_sram.sv
rtl/buf/km_buf_cells.sv
rtl/buf/km_buf_vltab.sv
rtl/buf/km_buf_settle.sv
rtl/buf/km_buf_wreng.sv
rtl/buf/km_buf_txw.sv
rtl/buf/km_buf_rxw.sv
rtl/buf/km_buf_rdeng.sv
rtl/buf/km_buf_rd.sv
rtl/buf/km_buf_lq.sv
rtl/buf/km_buf_txdone.sv
rtl/buf/km_buf_txq.sv
rtl/buf/km_buf_dist.sv
rtl/buf/km_buf_rxq.sv
rtl/buf/km_buf_mgr.sv
