TESTS += unit_async_fifo
run_unit_async_fifo:
	$(UNIT_VTEST) unit_async_fifo tb_async_fifo $(UNIT_OPT_O0) rtl/prim/km_sync_2ff.sv \
	  rtl/prim/km_sync_gray.sv rtl/prim/km_rst_sync.sv rtl/prim/km_async_fifo.sv -f rtl/prim/chk.f \
	  dv/unit/async_fifo/tb_async_fifo.sv -- +seed=11
