TESTS += unit_crc32
run_unit_crc32:
	$(UNIT_VTEST) unit_crc32 tb_crc32 $(UNIT_OPT_O0) rtl/prim/km_crc32_64.sv \
	  dv/unit/crc32/tb_crc32.sv dv/unit/crc32/crc32_ref.cpp -LDFLAGS -lz -- +seed=7
