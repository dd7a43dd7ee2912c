# Unit bench of km_ram_1r1w and km_ram_1p: each shape is a test, on the flop model (unit_ram_<shape>)
# and on the ASAP7 macro models (unit_ram_<shape>_asap7); each of the two builds is shared.
UNIT_RAM_SHAPES := 1r1w_32x46 1r1w_64x64 1r1w_64x128 1r1w_128x64 1r1w_256x8 \
  1r1w_256x17 1r1w_4096x12 1r1w_1024x105 1r1w_96x32 1r1w_20x13 \
  1p_576x32 1p_9216x32 1p_128x8 1p_4096x23 1p_256x101 \
  1p_4096x105 1p_48x9 1p_20x9
UNIT_RAM_SRC := -f rtl/prim/files.f -f rtl/prim/chk.f dv/unit/ram/tb_ram_ref_pkg.sv \
  dv/unit/ram/tb_macro_tag.sv dv/unit/ram/tb_ram_bench_pkg.sv \
  dv/unit/ram/tb_ram_shape.sv dv/unit/ram/tb_ram.sv
UNIT_RAM_ASAP7_SRC := +define+KM_ASAP7_MACROS --x-assign unique --x-initial unique -f dv/macro/files.f \
  $(UNIT_RAM_SRC)
UNIT_RAM_SEED := 1
TESTS += $(addprefix unit_ram_,$(UNIT_RAM_SHAPES)) $(addsuffix _asap7,$(addprefix unit_ram_,$(UNIT_RAM_SHAPES)))

$(addsuffix _asap7,$(addprefix run_unit_ram_,$(UNIT_RAM_SHAPES))): run_unit_ram_%_asap7:
	VTEST_OBJ=build/unit_ram_asap7_obj $(UNIT_VTEST) unit_ram_$*_asap7 tb_ram \
	  $(UNIT_OPT_O0) $(UNIT_RAM_ASAP7_SRC) -- +shape=$* +seed=$(UNIT_RAM_SEED) +km_macro_random

$(addprefix run_unit_ram_,$(UNIT_RAM_SHAPES)): run_unit_ram_%:
	VTEST_OBJ=build/unit_ram_obj $(UNIT_VTEST) unit_ram_$* tb_ram $(UNIT_OPT_O0) \
	  $(UNIT_RAM_SRC) -- +shape=$* +seed=$(UNIT_RAM_SEED)
