# Unit bench of km_fifo_sync: each shape is a test, with the storage on the flop model
# (unit_fifo_sync_<shape>) and on the ASAP7 macro models (unit_fifo_sync_<shape>_asap7).
UNIT_FIFO_SYNC_SHAPES := 4x42 8x119 32x71
UNIT_FIFO_SYNC_SRC := -f rtl/prim/files.f -f rtl/prim/chk.f dv/unit/ram/tb_ram_ref_pkg.sv \
  dv/unit/ram/tb_macro_tag.sv dv/unit/fifo_sync/tb_fifo_ref_pkg.sv \
  dv/unit/fifo_sync/tb_fifo_bench_pkg.sv dv/unit/fifo_sync/tb_fifo_sync_shape.sv \
  dv/unit/fifo_sync/tb_fifo_sync.sv
UNIT_FIFO_SYNC_ASAP7_SRC := +define+KM_ASAP7_MACROS --x-assign unique --x-initial unique \
  -f dv/macro/files.f $(UNIT_FIFO_SYNC_SRC)
UNIT_FIFO_SYNC_SEED := 1
TESTS += $(addprefix unit_fifo_sync_,$(UNIT_FIFO_SYNC_SHAPES)) \
  $(addsuffix _asap7,$(addprefix unit_fifo_sync_,$(UNIT_FIFO_SYNC_SHAPES)))

$(addsuffix _asap7,$(addprefix run_unit_fifo_sync_,$(UNIT_FIFO_SYNC_SHAPES))): run_unit_fifo_sync_%_asap7:
	VTEST_OBJ=build/unit_fifo_sync_asap7_obj $(UNIT_VTEST) unit_fifo_sync_$*_asap7 tb_fifo_sync \
	  $(UNIT_OPT_O0) $(UNIT_FIFO_SYNC_ASAP7_SRC) -- +shape=$* +seed=$(UNIT_FIFO_SYNC_SEED) \
	  +km_macro_random

$(addprefix run_unit_fifo_sync_,$(UNIT_FIFO_SYNC_SHAPES)): run_unit_fifo_sync_%:
	VTEST_OBJ=build/unit_fifo_sync_obj $(UNIT_VTEST) unit_fifo_sync_$* tb_fifo_sync $(UNIT_OPT_O0) \
	  $(UNIT_FIFO_SYNC_SRC) -- +shape=$* +seed=$(UNIT_FIFO_SYNC_SEED)
