# Kintamani-MAC: lint, test, elab, synth, pnr. Each test fragment in dv/ adds its name to TESTS and a
# rule run_<name> that writes build/<name>/result (PASS or FAIL on its first line).
SHELL := /bin/bash
CONFIGS := bench flight
BUILD := build
VERILATOR ?= verilator
JOBS ?= $(shell nproc 2>/dev/null || echo 2)
TESTS :=
# COVERAGE=1: test benches built with line and cover-property coverage (dv/scripts/vtest.sh),
# each run writing build/<test>/coverage.dat for make coverage
COVERAGE ?= 0
export COVERAGE

.PHONY: all lint test coverage elab synth pnr mutants clean
all: lint test elab

include $(wildcard dv/*/*.mk dv/unit/*/*.mk)

# ---------------------------------------------------------------- lint
# the configurations are checked side by side (one core each)
lint:
	@$(MAKE) --no-print-directory -j $(JOBS) $(addprefix lint_,$(CONFIGS)) lint_asap7
lint_%:
	@mkdir -p $(BUILD)/lint_$*
	$(VERILATOR) --lint-only -Wall --top-module km_top -f rtl/km_$*.f -f rtl/km_chk.f \
	  --Mdir $(BUILD)/lint_$* 2>&1 | tee $(BUILD)/lint_$*/verilator.log; test $${PIPESTATUS[0]} -eq 0
	slang --top km_top -f rtl/km_$*.f -f rtl/km_chk.f 2>&1 | tee $(BUILD)/lint_$*/slang.log; \
	  test $${PIPESTATUS[0]} -eq 0

# the tape-out RAM path: bench with the ASAP7 macro mapping on the macro models (dv/macro), and
# every model on its own, as the bench instantiates only some of them
MACRO_MODELS := $(basename $(notdir $(wildcard dv/macro/fake*.sv)))
lint_asap7:
	@mkdir -p $(BUILD)/lint_asap7
	@test -n "$(MACRO_MODELS)" || { echo "no macro models in dv/macro"; exit 1; }
	$(VERILATOR) --lint-only -Wall --top-module km_top +define+KM_ASAP7_MACROS -f rtl/km_bench.f \
	  -f rtl/km_chk.f -f dv/macro/files.f --Mdir $(BUILD)/lint_asap7 2>&1 | \
	  tee $(BUILD)/lint_asap7/verilator.log; test $${PIPESTATUS[0]} -eq 0
	for m in $(MACRO_MODELS); do \
	  $(VERILATOR) --lint-only -Wall --top-module $$m -f dv/macro/files.f \
	    --Mdir $(BUILD)/lint_asap7 || exit 1; \
	done 2>&1 | tee -a $(BUILD)/lint_asap7/verilator.log; test $${PIPESTATUS[0]} -eq 0
	slang --top km_top $(addprefix --top ,$(MACRO_MODELS)) +define+KM_ASAP7_MACROS \
	  -f rtl/km_bench.f -f rtl/km_chk.f -f dv/macro/files.f 2>&1 | \
	  tee $(BUILD)/lint_asap7/slang.log; test $${PIPESTATUS[0]} -eq 0

# ---------------------------------------------------------------- elab
elab:
	@$(MAKE) --no-print-directory -j $(JOBS) $(addprefix elab_,$(CONFIGS))
elab_%:
	@mkdir -p $(BUILD)/elab_$*
	TMPDIR=/tmp syn/elab.sh $* $(BUILD)/elab_$*

# ---------------------------------------------------------------- test
# the first top-level test of each configuration builds the bench that the others reuse, so the
# rest can run in parallel
TESTS_FIRST := tb_be_loop tb_flight_smoke
# the longest runs start first, so that the last minutes do not leave cores idle
TESTS_LONG := tb_tx_tt_1g tb_commit_load_flight tb_tx_resv_mix_100m tb_commit_load tb_tx_tt_10g
TESTS_REST := $(filter $(TESTS_LONG),$(TESTS)) $(filter-out $(TESTS_FIRST) $(TESTS_LONG),$(TESTS))
test:
	@mkdir -p $(BUILD)
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix run_,$(filter $(TESTS_FIRST),$(TESTS))); true
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix run_,$(TESTS_REST)); true
	@dv/scripts/summary.sh $(BUILD) $(TESTS)

# ---------------------------------------------------------------- mutants
# the deliberate faults of dv/mutants/mutants.tsv, each on a copy under build/mutants
mutants:
	dv/scripts/mutants.sh

# ---------------------------------------------------------------- coverage
# after make COVERAGE=1 test: merges every test's build/<test>/coverage.dat, reports the RTL line
# and branch figures and the cover points into build/coverage/summary.txt (doc/verification.rst)
coverage:
	dv/scripts/coverage.sh $(BUILD) $(TESTS)

# ---------------------------------------------------------------- synth, pnr
# synth: the flight configuration by default (CFG=bench for the other); pnr: one unit of the
# bench configuration, UNIT=<module>. Neither is part of CI.
CFG ?= flight
synth:
	syn/synth.sh $(CFG) $(BUILD)/synth_$(CFG)

pnr:
	@test -n "$(UNIT)" || { echo "pnr: name the unit, make pnr UNIT=<module>"; exit 1; }
	syn/pnr.sh $(UNIT) $(BUILD)/pnr_$(UNIT)

clean:
	rm -rf $(BUILD)
