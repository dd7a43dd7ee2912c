# Build settings shared by the unit and formal_sva benches, whose runs are short next to their
# builds. The Verilator runtime is the same C++ in every bench: ccache compiles it once.
UNIT_CCACHE := $(if $(shell command -v ccache),ccache)
UNIT_VTEST = OBJCACHE=$${OBJCACHE:-$(UNIT_CCACHE)} CCACHE_DIR=$${CCACHE_DIR:-$(CURDIR)/$(BUILD)/ccache} \
  dv/scripts/vtest.sh
