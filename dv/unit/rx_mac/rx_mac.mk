# km_rx_mac unit bench: the receive error table, fragments of 1-12 bytes, runts and oversize
# frames to one past the length field's longest (2,048 bytes, counted 2,047).
TESTS += unit_rx_mac
run_unit_rx_mac:
	$(UNIT_VTEST) unit_rx_mac tb_rx_mac $(UNIT_OPT_O0) --timescale 1ns/1ps \
	  rtl/cfg/km_cfg_pkg_bench.sv rtl/km_pkg.sv -f rtl/prim/files.f -f rtl/mac/files.f \
	  -f rtl/prim/chk.f -f rtl/mac/chk.f \
	  dv/unit/rx_mac/tb_rx_mac.sv dv/unit/crc32/crc32_ref.cpp -LDFLAGS -lz -- +seed=3
