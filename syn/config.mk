# OpenROAD flow settings for Kintamani-MAC on ASAP7: the whole top (syn/synth.sh) or one unit
# (syn/pnr.sh, KM_UNIT). KM_CFG, KM_FILES and KM_ROOT come from those scripts.
export PLATFORM = asap7
KM_UNIT ?= km_top
export DESIGN_NAME = $(KM_UNIT)
export DESIGN_NICKNAME = $(if $(filter km_top,$(KM_UNIT)),km_$(KM_CFG),$(KM_UNIT)_$(KM_CFG))
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_FILES = $(KM_FILES)
export VERILOG_DEFINES = -D KM_ASAP7_MACROS
export SDC_FILE = $(KM_ROOT)/syn/constraints.sdc
# the flow reads ABC's target from the SDC's first -period, which here is a variable
export ABC_CLOCK_PERIOD_IN_PS = 2000

KM_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 fakeram_32x46 fakeram_64x20 \
  fakeram_64x22 fakeram_256x64 fakeram_256x128 fakeram_512x8 fakeregfile_32x46 fakeregfile_64x64 \
  fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(KM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(KM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.5
# layout: repair past zero so that detailed-route parasitics do not undo it
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 15
export PRE_CTS_TCL = $(KM_ROOT)/syn/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(KM_ROOT)/syn/hold_repair.tcl

# Pin-limited units: the broadcast register port needs more die edge than the cells' area
# gives at the default utilisation (place_pins: 1,558 pins, 968 slots on km_sch_cmt).
KM_PIN_LIMITED = km_sch_cmt
ifneq ($(filter $(KM_PIN_LIMITED),$(KM_UNIT)),)
export CORE_UTILIZATION = 15
endif
