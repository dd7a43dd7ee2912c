# Build settings shared by the unit and formal_sva benches, whose runs are short next to their
# builds. The Verilator runtime is the same C++ in every bench: ccache compiles it once.
UNIT_CCACHE := $(if $(shell command -v ccache),ccache)
UNIT_VTEST = VTEST_LTO=0 OBJCACHE=$${OBJCACHE:-$(UNIT_CCACHE)} \
  CCACHE_DIR=$${CCACHE_DIR:-$(CURDIR)/$(BUILD)/ccache} dv/scripts/vtest.sh
# Coverage builds compile the per-cycle C++ at -O2 (vtest.sh). A bench whose run takes seconds
# builds it at -O0 (unit_sync_engine on 2 cores: 232 CPU s of build and run at -O2, 81 at -O0,
# the run 5 s against 30 s); a longer run builds at -O1 (a third off the build, the same run).
UNIT_OPT_O0 = $(if $(filter 1,$(COVERAGE)),-MAKEFLAGS OPT_FAST=-O0)
UNIT_OPT_O1 = $(if $(filter 1,$(COVERAGE)),-MAKEFLAGS OPT_FAST=-O1)
